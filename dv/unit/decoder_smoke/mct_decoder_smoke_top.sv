// Smoke bench top: code block buffer and decoder core with flat bench ports
module mct_decoder_smoke_top
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso  = 16,
    parameter int unsigned AxiDataW = 256
) (
    input logic clk,
    input logic rst_n,

    // Region allocation
    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic [CbAddrW-1:0] alloc_words,
    output logic [CbAddrW-1:0] alloc_base,

    // One buffer write per stream and cycle, and the tails of a slot
    input logic [2:0] fill_en,
    input logic [2:0] fill_half,
    input logic [2:0][SisoIdW-1:0] fill_bank,
    input logic [2:0][CbAddrW:0] fill_addr,
    input logic [2:0][ChW-1:0] fill_data,
    input logic tail_en,
    input logic [JobSlotW-1:0] tail_slot,
    input tail_llr_t tail_data,

    // Shadow slot
    input  logic                    cfg_valid,
    input  logic                    cfg_pending,
    input  dec_cfg_t                cfg,
    output logic                    commit,
    input  logic     [JobSlots-1:0] abort_bits,

    // Results and region release
    output logic                      result_valid,
    output dec_result_t               result,
    output logic                      release_valid,
    output logic        [CbAddrW-1:0] release_words,

    // Output write client
    output logic                  out_req_valid,
    input  logic                  out_req_ready,
    output logic [     AddrW-1:0] out_req_addr,
    output logic [ DmaBeatsW-1:0] out_req_beats,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [  AxiDataW-1:0] out_data,
    output logic [AxiDataW/8-1:0] out_strb,
    output logic                  out_last,
    input  logic                  out_rsp_valid,
    input  logic [           1:0] out_rsp_resp,

    // Fence and performance
    input  logic [NumSiso-1:0] fence_mask,
    output logic [NumSiso-1:0] fence_ack,
    output logic               perf_busy,
    output logic               perf_block,
    output logic               perf_idle_ready,
    output logic               perf_idle_not_ready
);

  localparam int unsigned Streams = 3;
  localparam int unsigned Halves = 2;

  logic [Streams-1:0][Halves-1:0][NumSiso-1:0] wr_en;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] wr_addr;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0][ChW-1:0] wr_data;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0] rd_en;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] rd_addr;
  logic [Streams-1:0][Halves-1:0][NumSiso-1:0][ChW-1:0] rd_data;
  logic [JobSlotW-1:0] tail_rd_slot;
  tail_llr_t tail_rd_data;

  always_comb begin
    wr_en   = '0;
    wr_addr = '0;
    wr_data = '0;
    for (int stream = 0; stream < Streams; stream++) begin
      wr_en[stream][fill_half[stream]][fill_bank[stream]]   = fill_en[stream];
      wr_addr[stream][fill_half[stream]][fill_bank[stream]] = fill_addr[stream];
      wr_data[stream][fill_half[stream]][fill_bank[stream]] = fill_data[stream];
    end
  end

  mct_cb_buffer #(
      .NumSiso  (NumSiso),
      .PoolWords(cb_pool_words(NumSiso))
  ) u_cb_buffer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctx_cb_alloc_valid  (alloc_valid),
      .cb_ctx_alloc_ready  (alloc_ready),
      .ctx_cb_alloc_words  (alloc_words),
      .cb_ctx_alloc_base   (alloc_base),
      .dec_cb_release_valid(release_valid),
      .dec_cb_release_words(release_words),
      .rr_cb_wr_en         (wr_en),
      .rr_cb_wr_addr       (wr_addr),
      .rr_cb_wr_data       (wr_data),
      .rr_cb_tail_wr_en    (tail_en),
      .rr_cb_tail_wr_slot  (tail_slot),
      .rr_cb_tail_wr_data  (tail_data),
      .dec_cb_rd_en        (rd_en),
      .dec_cb_rd_addr      (rd_addr),
      .cb_dec_rd_data      (rd_data),
      .dec_cb_tail_rd_slot (tail_rd_slot),
      .cb_dec_tail_rd_data (tail_rd_data)
  );

  mct_decoder #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_decoder (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctx_dec_cfg_valid           (cfg_valid),
      .ctx_dec_cfg                 (cfg),
      .ctx_dec_pending             (cfg_pending),
      .ctx_dec_abort               (abort_bits),
      .dec_ctx_commit              (commit),
      .dec_ctx_result_valid        (result_valid),
      .dec_ctx_result              (result),
      .dec_cb_rd_en                (rd_en),
      .dec_cb_rd_addr              (rd_addr),
      .cb_dec_rd_data              (rd_data),
      .dec_cb_tail_rd_slot         (tail_rd_slot),
      .cb_dec_tail_rd_data         (tail_rd_data),
      .dec_cb_release_valid        (release_valid),
      .dec_cb_release_words        (release_words),
      .dec_dma_out_req_valid       (out_req_valid),
      .dma_dec_out_req_ready       (out_req_ready),
      .dec_dma_out_req_addr        (out_req_addr),
      .dec_dma_out_req_beats       (out_req_beats),
      .dec_dma_out_valid           (out_valid),
      .dma_dec_out_ready           (out_ready),
      .dec_dma_out_data            (out_data),
      .dec_dma_out_strb            (out_strb),
      .dec_dma_out_last            (out_last),
      .dma_dec_out_rsp_valid       (out_rsp_valid),
      .dma_dec_out_rsp_resp        (out_rsp_resp),
      .regs_dec_fence_mask         (fence_mask),
      .dec_regs_fence_ack          (fence_ack),
      .dec_regs_perf_busy          (perf_busy),
      .dec_regs_perf_block         (perf_block),
      .dec_regs_perf_idle_ready    (perf_idle_ready),
      .dec_regs_perf_idle_not_ready(perf_idle_not_ready)
  );

endmodule
