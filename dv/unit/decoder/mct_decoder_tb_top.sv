// Decoder unit bench top: code block buffer and decoder core with flat bench ports
module mct_decoder_tb_top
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

    // One buffer write per stream and cycle
    input logic [          2:0]              fill_en,
    input logic [          2:0]              fill_half,
    input logic [          2:0][SisoIdW-1:0] fill_bank,
    input logic [          2:0][  CbAddrW:0] fill_addr,
    input logic [          2:0][    ChW-1:0] fill_data,
    input logic                              tail_en,
    input logic [ JobSlotW-1:0]              tail_slot,
    input logic [TailSteps-1:0][    ChW-1:0] tail_sys1,
    input logic [TailSteps-1:0][    ChW-1:0] tail_par1,
    input logic [TailSteps-1:0][    ChW-1:0] tail_sys2,
    input logic [TailSteps-1:0][    ChW-1:0] tail_par2,

    // Block configuration, assembled into dec_cfg_t below
    input  logic                               cfg_valid,
    input  logic                               cfg_pending,
    input  logic                               cfg_skip,
    input  logic                               cfg_code,
    input  logic [  JobSlotW-1:0]              cfg_slot,
    input  logic [        KW-1:0]              cfg_k,
    input  logic [LaneCountW-1:0]              cfg_p,
    input  logic [ GroupLogW-1:0]              cfg_group_log,
    input  logic [        KW-1:0]              cfg_m,
    input  logic [  WindowsW-1:0]              cfg_windows,
    input  logic [           4:0]              cfg_last_window_r4,
    input  logic [        KW-1:0]              cfg_f1,
    input  logic [        KW-1:0]              cfg_f2,
    input  logic [   SisoMax-1:0][SisoIdW-1:0] cfg_lane_q0,
    input  logic [   SisoMax-1:0][SisoIdW-1:0] cfg_lane_c,
    input  logic [   SisoIdW-1:0]              cfg_delta_q0,
    input  logic [        KW-1:0]              cfg_delta_r0,
    input  logic [   SisoIdW-1:0]              cfg_second_q,
    input  logic [        KW-1:0]              cfg_second_r,
    input  logic [   SisoMax-1:0][SisoIdW-1:0] cfg_arp_lane_q0,
    input  logic [           3:0][SisoIdW-1:0] cfg_arp_increment_q,
    input  logic [           3:0][   DbNW-1:0] cfg_arp_increment_r,
    input  logic                               cfg_algo,
    input  logic [    ScaleW-1:0]              cfg_scale,
    input  logic [     IterW-1:0]              cfg_it_min,
    input  logic [     IterW-1:0]              cfg_it_max,
    input  logic [           1:0]              cfg_stop,
    input  logic [           1:0]              cfg_crc,
    input  logic [      CrcW-1:0]              cfg_crc_poly,
    input  logic [   CbAddrW-1:0]              cfg_cb_base,
    input  logic [     AddrW-1:0]              cfg_out_addr,
    output logic                               commit,
    input  logic [  JobSlots-1:0]              abort_bits,

    // Block results
    output logic                result_valid,
    output logic [JobSlotW-1:0] result_slot,
    output logic                result_aborted,
    output logic [   IterW-1:0] result_iterations,
    output logic                result_crc_checked,
    output logic                result_crc_pass,
    output logic                result_dma_error,
    output logic [         7:0] result_dma_reason,
    output logic                release_valid,
    output logic [ CbAddrW-1:0] release_words,
    output logic                cb_read,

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

    // Fencing and performance
    input  logic [NumSiso-1:0] fence_mask,
    output logic [NumSiso-1:0] fence_ack,
    output logic               perf_busy,
    output logic               perf_block,
    output logic               perf_idle_ready,
    output logic               perf_idle_not_ready,
    output logic               perf_drain_wait,
    output logic [        2:0] perf_blocks,
    output logic [        4:0] perf_engines
);

  localparam int unsigned Streams = 3;
  localparam int unsigned Halves = 2;

  logic        [ Streams-1:0][Halves-1:0][NumSiso-1:0]            rr_cb_wr_en;
  logic        [ Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] rr_cb_wr_addr;
  logic        [ Streams-1:0][Halves-1:0][NumSiso-1:0][  ChW-1:0] rr_cb_wr_data;
  tail_llr_t                                                      rr_cb_tail_wr_data;
  logic        [ Streams-1:0][Halves-1:0][NumSiso-1:0]            dec_cb_rd_en;
  logic        [ Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] dec_cb_rd_addr;
  logic        [ Streams-1:0][Halves-1:0][NumSiso-1:0][  ChW-1:0] cb_dec_rd_data;
  logic        [JobSlotW-1:0]                                     dec_cb_tail_rd_slot;
  tail_llr_t                                                      cb_dec_tail_rd_data;
  dec_cfg_t                                                       ctx_dec_cfg;
  dec_result_t                                                    dec_ctx_result;

  // Flat writes to one-hot bank ports
  always_comb begin
    rr_cb_wr_en   = '0;
    rr_cb_wr_addr = '0;
    rr_cb_wr_data = '0;
    for (int stream = 0; stream < Streams; stream++) begin
      rr_cb_wr_en[stream][fill_half[stream]][fill_bank[stream]]   = fill_en[stream];
      rr_cb_wr_addr[stream][fill_half[stream]][fill_bank[stream]] = fill_addr[stream];
      rr_cb_wr_data[stream][fill_half[stream]][fill_bank[stream]] = fill_data[stream];
    end
  end

  assign rr_cb_tail_wr_data.sys1 = tail_sys1;
  assign rr_cb_tail_wr_data.par1 = tail_par1;
  assign rr_cb_tail_wr_data.sys2 = tail_sys2;
  assign rr_cb_tail_wr_data.par2 = tail_par2;

  // Configuration record
  always_comb begin
    ctx_dec_cfg                 = '0;
    ctx_dec_cfg.code            = code_e'(cfg_code);
    ctx_dec_cfg.arp.lane_q0     = cfg_arp_lane_q0;
    ctx_dec_cfg.arp.increment_q = cfg_arp_increment_q;
    ctx_dec_cfg.arp.increment_r = cfg_arp_increment_r;
    ctx_dec_cfg.skip            = cfg_skip;
    ctx_dec_cfg.slot            = cfg_slot;
    ctx_dec_cfg.k               = cfg_k;
    ctx_dec_cfg.p               = cfg_p;
    ctx_dec_cfg.group_log       = cfg_group_log;
    ctx_dec_cfg.m               = cfg_m;
    ctx_dec_cfg.windows         = cfg_windows;
    ctx_dec_cfg.last_window_r4  = cfg_last_window_r4;
    ctx_dec_cfg.f1              = cfg_f1;
    ctx_dec_cfg.f2              = cfg_f2;
    ctx_dec_cfg.qpp.lane_q0     = cfg_lane_q0;
    ctx_dec_cfg.qpp.lane_c      = cfg_lane_c;
    ctx_dec_cfg.qpp.delta_q0    = cfg_delta_q0;
    ctx_dec_cfg.qpp.delta_r0    = cfg_delta_r0;
    ctx_dec_cfg.qpp.second_q    = cfg_second_q;
    ctx_dec_cfg.qpp.second_r    = cfg_second_r;
    ctx_dec_cfg.algo            = cfg_algo;
    ctx_dec_cfg.scale           = cfg_scale;
    ctx_dec_cfg.it_min          = cfg_it_min;
    ctx_dec_cfg.it_max          = cfg_it_max;
    ctx_dec_cfg.stop            = cfg_stop;
    ctx_dec_cfg.crc             = cfg_crc;
    ctx_dec_cfg.crc_poly        = cfg_crc_poly;
    ctx_dec_cfg.cb_base         = cfg_cb_base;
    ctx_dec_cfg.out_addr        = cfg_out_addr;
  end

  assign result_slot        = dec_ctx_result.slot;
  assign result_aborted     = dec_ctx_result.aborted;
  assign result_iterations  = dec_ctx_result.iterations;
  assign result_crc_checked = dec_ctx_result.crc_checked;
  assign result_crc_pass    = dec_ctx_result.crc_pass;
  assign result_dma_error   = dec_ctx_result.dma_error;
  assign result_dma_reason  = dec_ctx_result.dma_reason;

  // Any code block read, for the bench's idle count
  assign cb_read            = |dec_cb_rd_en;

  mct_cb_buffer #(
      .NumSiso(NumSiso)
  ) u_cb_buffer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctx_cb_alloc_valid  (alloc_valid),
      .cb_ctx_alloc_ready  (alloc_ready),
      .ctx_cb_alloc_words  (alloc_words),
      .cb_ctx_alloc_base   (alloc_base),
      .dec_cb_release_valid(release_valid),
      .dec_cb_release_words(release_words),
      .rr_cb_wr_en         (rr_cb_wr_en),
      .rr_cb_wr_addr       (rr_cb_wr_addr),
      .rr_cb_wr_data       (rr_cb_wr_data),
      .rr_cb_tail_wr_en    (tail_en),
      .rr_cb_tail_wr_slot  (tail_slot),
      .rr_cb_tail_wr_data  (rr_cb_tail_wr_data),
      .dec_cb_rd_en        (dec_cb_rd_en),
      .dec_cb_rd_addr      (dec_cb_rd_addr),
      .cb_dec_rd_data      (cb_dec_rd_data),
      .dec_cb_tail_rd_slot (dec_cb_tail_rd_slot),
      .cb_dec_tail_rd_data (cb_dec_tail_rd_data)
  );

  mct_decoder #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_decoder (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctx_dec_cfg_valid           (cfg_valid),
      .ctx_dec_cfg                 (ctx_dec_cfg),
      .ctx_dec_pending             (cfg_pending),
      .ctx_dec_abort               (abort_bits),
      .dec_ctx_commit              (commit),
      .dec_ctx_result_valid        (result_valid),
      .dec_ctx_result              (dec_ctx_result),
      .dec_cb_rd_en                (dec_cb_rd_en),
      .dec_cb_rd_addr              (dec_cb_rd_addr),
      .cb_dec_rd_data              (cb_dec_rd_data),
      .dec_cb_tail_rd_slot         (dec_cb_tail_rd_slot),
      .cb_dec_tail_rd_data         (cb_dec_tail_rd_data),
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
      .dec_regs_perf_idle_not_ready(perf_idle_not_ready),
      .dec_regs_perf_drain_wait    (perf_drain_wait),
      .dec_regs_perf_blocks        (perf_blocks),
      .dec_regs_perf_engines       (perf_engines)
  );

endmodule
