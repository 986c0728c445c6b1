// Code block buffer pool
//
// Three streams of two halves with NumSiso banks each hold the channel LLRs of
// the blocks between rate recovery and the decoder. Regions are handed out from
// a ring in allocation order and freed oldest first, and the ports carry the
// unwrapped address (region base plus word index), which we wrap here with one
// compare-subtract. The tails of each job slot are kept in a small flop store.
module mct_cb_buffer
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax,
    parameter int unsigned PoolWords = cb_pool_words(NumSiso),
    localparam int unsigned Streams = 3,
    localparam int unsigned Halves = 2
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         ctx_cb_alloc_valid,
    output logic                                                         cb_ctx_alloc_ready,
    input  logic      [ CbAddrW-1:0]                                     ctx_cb_alloc_words,
    output logic      [ CbAddrW-1:0]                                     cb_ctx_alloc_base,
    input  logic                                                         dec_cb_release_valid,
    input  logic      [ CbAddrW-1:0]                                     dec_cb_release_words,
    input  logic      [ Streams-1:0][Halves-1:0][NumSiso-1:0]            rr_cb_wr_en,
    input  logic      [ Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] rr_cb_wr_addr,
    input  logic      [ Streams-1:0][Halves-1:0][NumSiso-1:0][  ChW-1:0] rr_cb_wr_data,
    input  logic                                                         rr_cb_tail_wr_en,
    input  logic      [JobSlotW-1:0]                                     rr_cb_tail_wr_slot,
    input  tail_llr_t                                                    rr_cb_tail_wr_data,
    input  logic      [ Streams-1:0][Halves-1:0][NumSiso-1:0]            dec_cb_rd_en,
    input  logic      [ Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] dec_cb_rd_addr,
    output logic      [ Streams-1:0][Halves-1:0][NumSiso-1:0][  ChW-1:0] cb_dec_rd_data,
    input  logic      [JobSlotW-1:0]                                     dec_cb_tail_rd_slot,
    output tail_llr_t                                                    cb_dec_tail_rd_data
);

  localparam int unsigned RamAddrW = (PoolWords > 1) ? $clog2(PoolWords) : 1;
  // A 6-bit bank has no register file shape of its own, so the wrapper may put
  // eight consecutive words of a bank in one 64-bit macro word
  localparam int unsigned BankFold = 8;
  localparam logic [CbAddrW:0] PoolLimit = (CbAddrW + 1)'(PoolWords);

  if (PoolWords > (1 << CbAddrW)) begin : g_size_check
    $error("code block pool of %0d words is beyond the address width", PoolWords);
  end

  function automatic logic [CbAddrW-1:0] wrap(input logic [CbAddrW:0] addr);
    return (addr >= PoolLimit) ? CbAddrW'(addr - PoolLimit) : CbAddrW'(addr);
  endfunction

  // Ring allocator
  logic [CbAddrW:0] used_q;
  logic [CbAddrW-1:0] alloc_ptr_q;
  logic alloc_fire;
  logic [CbAddrW:0] used_after_alloc;
  logic [CbAddrW:0] used_d;

  assign used_after_alloc = used_q + (CbAddrW + 1)'(ctx_cb_alloc_words);
  assign cb_ctx_alloc_ready = (used_after_alloc <= PoolLimit);
  assign cb_ctx_alloc_base = alloc_ptr_q;
  assign alloc_fire = ctx_cb_alloc_valid && cb_ctx_alloc_ready;

  always_comb begin
    used_d = alloc_fire ? used_after_alloc : used_q;
    if (dec_cb_release_valid) begin
      used_d = used_d - (CbAddrW + 1)'(dec_cb_release_words);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      alloc_ptr_q <= '0;
    end else begin
      if (alloc_fire || dec_cb_release_valid) begin
        used_q <= used_d;
      end
      if (alloc_fire) begin
        alloc_ptr_q <= wrap({1'b0, alloc_ptr_q} + (CbAddrW + 1)'(ctx_cb_alloc_words));
      end
    end
  end

  // LLR banks
  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    for (genvar half = 0; half < Halves; half++) begin : g_half
      for (genvar bank = 0; bank < NumSiso; bank++) begin : g_bank
        mct_ram_1r1w #(
            .Words  (PoolWords),
            .Width  (ChW),
            .FoldMax(BankFold)
        ) u_ram (
            .clk    (clk),
            .wr_en  (rr_cb_wr_en[stream][half][bank]),
            .wr_addr(RamAddrW'(wrap(rr_cb_wr_addr[stream][half][bank]))),
            .wr_data(rr_cb_wr_data[stream][half][bank]),
            .rd_en  (dec_cb_rd_en[stream][half][bank]),
            .rd_addr(RamAddrW'(wrap(dec_cb_rd_addr[stream][half][bank]))),
            .rd_data(cb_dec_rd_data[stream][half][bank])
        );
      end
    end
  end

  // Tail store
  tail_llr_t tail_q[JobSlots];

  always_ff @(posedge clk) begin
    if (rr_cb_tail_wr_en) begin
      tail_q[rr_cb_tail_wr_slot] <= rr_cb_tail_wr_data;
    end
  end

  assign cb_dec_tail_rd_data = tail_q[dec_cb_tail_rd_slot];

endmodule
