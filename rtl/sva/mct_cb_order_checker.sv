// Code block regions come back in the order and size the context unit allocated them
module mct_cb_order_checker
  import mct_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctx_cb_alloc_valid,
    input logic cb_ctx_alloc_ready,
    input logic [CbAddrW-1:0] ctx_cb_alloc_words,
    input logic dec_cb_release_valid,
    input logic [CbAddrW-1:0] dec_cb_release_words
);

  localparam int unsigned Depth = 2 * JobSlots;
  localparam int unsigned PtrW = $clog2(Depth);

  logic checks_on;
  logic [CbAddrW-1:0] words_q[Depth];
  logic [PtrW:0] allocs_q;
  logic [PtrW:0] releases_q;
  logic alloc_take;

  assign alloc_take = ctx_cb_alloc_valid && cb_ctx_alloc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on  <= 1'b0;
      allocs_q   <= '0;
      releases_q <= '0;
    end else begin
      checks_on <= 1'b1;
      if (alloc_take) allocs_q <= allocs_q + 1'b1;
      if (dec_cb_release_valid) releases_q <= releases_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) words_q[allocs_q[PtrW-1:0]] <= ctx_cb_alloc_words;
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_cb_release_valid |-> (releases_q != allocs_q))
  else $error("region released before it was allocated");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_cb_release_valid |-> (dec_cb_release_words == words_q[releases_q[PtrW-1:0]]))
  else $error("region released out of allocation order or with another size");

  assert property (@(posedge clk) disable iff (!checks_on)
      (allocs_q - releases_q) <= (PtrW + 1)'(Depth))
  else $error("more regions allocated than the checker follows");

endmodule

bind mct_top mct_cb_order_checker u_cb_order_checker (.*);
