// Allocation and address checks for mct_cb_buffer
module mct_cb_buffer_checker
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax,
    parameter int unsigned PoolWords = cb_pool_words(NumSiso),
    localparam int unsigned Streams = 3,
    localparam int unsigned Halves = 2
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   ctx_cb_alloc_valid,
    input logic                                                   cb_ctx_alloc_ready,
    input logic [CbAddrW-1:0]                                     ctx_cb_alloc_words,
    input logic                                                   dec_cb_release_valid,
    input logic [CbAddrW-1:0]                                     dec_cb_release_words,
    input logic [Streams-1:0][Halves-1:0][NumSiso-1:0]            rr_cb_wr_en,
    input logic [Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] rr_cb_wr_addr,
    input logic [Streams-1:0][Halves-1:0][NumSiso-1:0]            dec_cb_rd_en,
    input logic [Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] dec_cb_rd_addr,
    input logic [  CbAddrW:0]                                     used_q
);

  // Oldest allocated word, which the buffer itself does not need
  logic checks_on;
  logic [CbAddrW-1:0] oldest_q;

  function automatic int wrap(input int addr);
    return (addr >= PoolWords) ? addr - PoolWords : addr;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
      oldest_q  <= '0;
    end else begin
      checks_on <= 1'b1;
      if (dec_cb_release_valid) begin
        oldest_q <= CbAddrW'(wrap(int'(oldest_q) + int'(dec_cb_release_words)));
      end
    end
  end

  // An access must fall inside the allocated part of the ring
  function automatic bit outside(input logic [CbAddrW:0] addr, input logic [CbAddrW-1:0] oldest,
                                 input logic [CbAddrW:0] used);
    if (int'(addr) >= 2 * PoolWords) return 1'b1;
    return wrap(wrap(int'(addr)) + PoolWords - int'(oldest)) >= int'(used);
  endfunction

  logic wr_outside;
  logic rd_outside;

  always_comb begin
    wr_outside = 1'b0;
    rd_outside = 1'b0;
    for (int stream = 0; stream < Streams; stream++) begin
      for (int half = 0; half < Halves; half++) begin
        for (int bank = 0; bank < NumSiso; bank++) begin
          if (rr_cb_wr_en[stream][half][bank] && outside(
                  rr_cb_wr_addr[stream][half][bank], oldest_q, used_q
              )) begin
            wr_outside = 1'b1;
          end
          if (dec_cb_rd_en[stream][half][bank] && outside(
                  dec_cb_rd_addr[stream][half][bank], oldest_q, used_q
              )) begin
            rd_outside = 1'b1;
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
                   dec_cb_release_valid |-> (CbAddrW + 1)'(dec_cb_release_words) <= used_q)
  else $error("release of more words than are allocated");

  assert property (@(posedge clk) disable iff (!checks_on) used_q <= (CbAddrW + 1)'(PoolWords))
  else $error("allocated words exceed the pool");

  assert property (@(posedge clk) disable iff (!checks_on)
                   ctx_cb_alloc_valid && !cb_ctx_alloc_ready |=>
                   ctx_cb_alloc_valid && $stable(
      ctx_cb_alloc_words
  ))
  else $error("allocation request dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!checks_on) !wr_outside)
  else $error("write outside the allocated regions");

  assert property (@(posedge clk) disable iff (!checks_on) !rd_outside)
  else $error("read outside the allocated regions");

endmodule

bind mct_cb_buffer mct_cb_buffer_checker #(
    .NumSiso  (NumSiso),
    .PoolWords(PoolWords)
) u_cb_buffer_checker (.*);
