// Miter of iteration control against mutant M95 (report jobs posted with need_crc set)
module mct_fv_m95
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso    = 4,
    parameter  int unsigned AxiDataW   = 128,
    localparam int unsigned Segments   = pack_segments(NumSiso),
    localparam int unsigned ColumnRows = ChunkRows / NumSiso,
    localparam int unsigned IndexW     = (ColumnRows > 1) ? $clog2(ColumnRows) : 1,
    localparam int unsigned HdWordW    = $clog2(hd_words(NumSiso)),
    localparam int unsigned BlocksW    = $clog2(Segments + 1),
    localparam int unsigned EnginesW   = $clog2(NumSiso + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic ctx_dec_cfg_valid,
    input dec_cfg_t ctx_dec_cfg,
    input logic ctx_dec_pending,
    input logic [JobSlots-1:0] ctx_dec_abort,
    input logic dma_dec_out_req_ready,
    input logic dma_dec_out_ready,
    input logic dma_dec_out_rsp_valid,
    input logic [1:0] dma_dec_out_rsp_resp,
    input logic [NumSiso-1:0] regs_dec_fence_mask,
    input logic [Segments-1:0] pipe_idle,
    input logic [NumSiso-1:0] engine_idle,
    input logic [NumSiso-1:0] engine_busy,
    input logic [1:0][NumSiso-1:0] hd_wr_en,
    input logic [1:0][NumSiso-1:0] hd_wr_bit,
    input logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word,
    input logic [1:0][NumSiso-1:0][IndexW-1:0] hd_wr_index,

    // Read data of the hard-decision store, shared by both sides
    input logic [1:0][1:0][NumSiso-1:0][ColumnRows-1:0] store_rd_data
);

  typedef struct packed {
    logic dec_ctx_commit;
    logic dec_ctx_result_valid;
    dec_result_t dec_ctx_result;
    logic dec_cb_release_valid;
    logic [CbAddrW-1:0] dec_cb_release_words;
    logic dec_dma_out_req_valid;
    logic [AddrW-1:0] dec_dma_out_req_addr;
    logic [DmaBeatsW-1:0] dec_dma_out_req_beats;
    logic dec_dma_out_valid;
    logic [AxiDataW-1:0] dec_dma_out_data;
    logic [AxiDataW/8-1:0] dec_dma_out_strb;
    logic dec_dma_out_last;
    logic [NumSiso-1:0] dec_regs_fence_ack;
    logic dec_regs_perf_busy;
    logic dec_regs_perf_block;
    logic dec_regs_perf_idle_ready;
    logic dec_regs_perf_idle_not_ready;
    logic dec_regs_perf_drain_wait;
    logic [BlocksW-1:0] dec_regs_perf_blocks;
    logic [EnginesW-1:0] dec_regs_perf_engines;
    dec_cfg_t [Segments-1:0] ctx_cfg;
    logic [Segments-1:0] ctx_commit;
    logic [Segments-1:0] tail_valid;
    logic [Segments-1:0] half;
    logic [Segments-1:0] issue_valid;
    issue_t [Segments-1:0] issue;
    logic [Segments-1:0] agu_init;
    logic [Segments-1:0] agu_forward;
    logic [Segments-1:0][SegmentW-1:0] seg_ctx;
    logic [Segments-1:0] seg_owned;
    logic [NumSiso-1:0] fence_mask;
  } side_t;

  side_t gold;
  side_t gate;

  mct_iter_ctrl #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_gold_ctrl (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctx_dec_cfg_valid           (ctx_dec_cfg_valid),
      .ctx_dec_cfg                 (ctx_dec_cfg),
      .ctx_dec_pending             (ctx_dec_pending),
      .ctx_dec_abort               (ctx_dec_abort),
      .dec_ctx_commit              (gold.dec_ctx_commit),
      .dec_ctx_result_valid        (gold.dec_ctx_result_valid),
      .dec_ctx_result              (gold.dec_ctx_result),
      .dec_cb_release_valid        (gold.dec_cb_release_valid),
      .dec_cb_release_words        (gold.dec_cb_release_words),
      .dec_dma_out_req_valid       (gold.dec_dma_out_req_valid),
      .dma_dec_out_req_ready       (dma_dec_out_req_ready),
      .dec_dma_out_req_addr        (gold.dec_dma_out_req_addr),
      .dec_dma_out_req_beats       (gold.dec_dma_out_req_beats),
      .dec_dma_out_valid           (gold.dec_dma_out_valid),
      .dma_dec_out_ready           (dma_dec_out_ready),
      .dec_dma_out_data            (gold.dec_dma_out_data),
      .dec_dma_out_strb            (gold.dec_dma_out_strb),
      .dec_dma_out_last            (gold.dec_dma_out_last),
      .dma_dec_out_rsp_valid       (dma_dec_out_rsp_valid),
      .dma_dec_out_rsp_resp        (dma_dec_out_rsp_resp),
      .regs_dec_fence_mask         (regs_dec_fence_mask),
      .dec_regs_fence_ack          (gold.dec_regs_fence_ack),
      .dec_regs_perf_busy          (gold.dec_regs_perf_busy),
      .dec_regs_perf_block         (gold.dec_regs_perf_block),
      .dec_regs_perf_idle_ready    (gold.dec_regs_perf_idle_ready),
      .dec_regs_perf_idle_not_ready(gold.dec_regs_perf_idle_not_ready),
      .dec_regs_perf_drain_wait    (gold.dec_regs_perf_drain_wait),
      .dec_regs_perf_blocks        (gold.dec_regs_perf_blocks),
      .dec_regs_perf_engines       (gold.dec_regs_perf_engines),
      .ctx_cfg                     (gold.ctx_cfg),
      .ctx_commit                  (gold.ctx_commit),
      .tail_valid                  (gold.tail_valid),
      .half                        (gold.half),
      .issue_valid                 (gold.issue_valid),
      .issue                       (gold.issue),
      .agu_init                    (gold.agu_init),
      .agu_forward                 (gold.agu_forward),
      .pipe_idle                   (pipe_idle),
      .seg_ctx                     (gold.seg_ctx),
      .seg_owned                   (gold.seg_owned),
      .fence_mask                  (gold.fence_mask),
      .engine_idle                 (engine_idle),
      .engine_busy                 (engine_busy),
      .hd_wr_en                    (hd_wr_en),
      .hd_wr_bit                   (hd_wr_bit),
      .hd_wr_word                  (hd_wr_word),
      .hd_wr_index                 (hd_wr_index)
  );

  mct_iter_ctrl_gate #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_gate_ctrl (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctx_dec_cfg_valid           (ctx_dec_cfg_valid),
      .ctx_dec_cfg                 (ctx_dec_cfg),
      .ctx_dec_pending             (ctx_dec_pending),
      .ctx_dec_abort               (ctx_dec_abort),
      .dec_ctx_commit              (gate.dec_ctx_commit),
      .dec_ctx_result_valid        (gate.dec_ctx_result_valid),
      .dec_ctx_result              (gate.dec_ctx_result),
      .dec_cb_release_valid        (gate.dec_cb_release_valid),
      .dec_cb_release_words        (gate.dec_cb_release_words),
      .dec_dma_out_req_valid       (gate.dec_dma_out_req_valid),
      .dma_dec_out_req_ready       (dma_dec_out_req_ready),
      .dec_dma_out_req_addr        (gate.dec_dma_out_req_addr),
      .dec_dma_out_req_beats       (gate.dec_dma_out_req_beats),
      .dec_dma_out_valid           (gate.dec_dma_out_valid),
      .dma_dec_out_ready           (dma_dec_out_ready),
      .dec_dma_out_data            (gate.dec_dma_out_data),
      .dec_dma_out_strb            (gate.dec_dma_out_strb),
      .dec_dma_out_last            (gate.dec_dma_out_last),
      .dma_dec_out_rsp_valid       (dma_dec_out_rsp_valid),
      .dma_dec_out_rsp_resp        (dma_dec_out_rsp_resp),
      .regs_dec_fence_mask         (regs_dec_fence_mask),
      .dec_regs_fence_ack          (gate.dec_regs_fence_ack),
      .dec_regs_perf_busy          (gate.dec_regs_perf_busy),
      .dec_regs_perf_block         (gate.dec_regs_perf_block),
      .dec_regs_perf_idle_ready    (gate.dec_regs_perf_idle_ready),
      .dec_regs_perf_idle_not_ready(gate.dec_regs_perf_idle_not_ready),
      .dec_regs_perf_drain_wait    (gate.dec_regs_perf_drain_wait),
      .dec_regs_perf_blocks        (gate.dec_regs_perf_blocks),
      .dec_regs_perf_engines       (gate.dec_regs_perf_engines),
      .ctx_cfg                     (gate.ctx_cfg),
      .ctx_commit                  (gate.ctx_commit),
      .tail_valid                  (gate.tail_valid),
      .half                        (gate.half),
      .issue_valid                 (gate.issue_valid),
      .issue                       (gate.issue),
      .agu_init                    (gate.agu_init),
      .agu_forward                 (gate.agu_forward),
      .pipe_idle                   (pipe_idle),
      .seg_ctx                     (gate.seg_ctx),
      .seg_owned                   (gate.seg_owned),
      .fence_mask                  (gate.fence_mask),
      .engine_idle                 (engine_idle),
      .engine_busy                 (engine_busy),
      .hd_wr_en                    (hd_wr_en),
      .hd_wr_bit                   (hd_wr_bit),
      .hd_wr_word                  (hd_wr_word),
      .hd_wr_index                 (hd_wr_index)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !rst_n);

  // Both sides read the same store, so its read port must match
  logic store_ok;

  assign store_ok = (u_gold_ctrl.store_rd_en == u_gate_ctrl.store_rd_en) &&
      (!u_gold_ctrl.store_rd_en || (u_gold_ctrl.store_rd_word == u_gate_ctrl.store_rd_word));

  // Induction invariants on the two registers that the mutant side keeps: a queued or
  // current post job matches but for need_crc of a report, and the current job only
  // counts once the post unit has left idle, because job_q has no reset
  localparam logic [3:0] PostIdle = 4'd0;
  localparam logic [3:0] PostStart = 4'd1;
  localparam int unsigned PtrW = $clog2(PostDepth);
  localparam int unsigned CountW = $clog2(PostDepth + 1);

  function automatic logic same_job(post_job_t a, post_job_t b);
    post_job_t a_masked;
    post_job_t b_masked;
    a_masked = a;
    b_masked = b;
    if (a.kind == POST_REPORT) begin
      a_masked.need_crc = 1'b0;
      b_masked.need_crc = 1'b0;
    end
    return a_masked == b_masked;
  endfunction

  logic [PostDepth-1:0] queued_ok;
  logic current_ok;

  for (genvar entry = 0; entry < PostDepth; entry++) begin : g_entry
    logic [PtrW-1:0] offset;

    assign offset = PtrW'(entry) - u_gold_ctrl.u_post.u_job_fifo.rd_ptr_q;
    assign queued_ok[entry] = (CountW'(offset) >= u_gold_ctrl.u_post.u_job_fifo.count_q) ||
        same_job(
        u_gold_ctrl.u_post.u_job_fifo.entries_q[entry],
        u_gate_ctrl.u_post.u_job_fifo.entries_q[entry]
    );
  end

  // The queue's own pointers, which the induction needs to know which entries are queued
  logic pointers_ok;

  assign pointers_ok = (u_gold_ctrl.u_post.u_job_fifo.count_q <= CountW'(PostDepth)) &&
      (u_gold_ctrl.u_post.u_job_fifo.wr_ptr_q ==
       PtrW'(u_gold_ctrl.u_post.u_job_fifo.rd_ptr_q + u_gold_ctrl.u_post.u_job_fifo.count_q));

  assign current_ok = (u_gold_ctrl.u_post.state_q == PostIdle) || same_job(
      u_gold_ctrl.u_post.job_q, u_gate_ctrl.u_post.job_q
  );

  // A report goes from start straight back to idle
  logic report_ok;

  assign report_ok = (u_gold_ctrl.u_post.state_q == PostIdle) ||
      (u_gold_ctrl.u_post.state_q == PostStart) || (u_gold_ctrl.u_post.job_q.kind != POST_REPORT);

  // Outputs, each payload only with its valid. The job registers have no reset, so a
  // payload can differ between the sides while its valid is low.
  side_t gold_read;
  side_t gate_read;

  always_comb begin
    gold_read = gold;
    gate_read = gate;
    if (!gold.dec_ctx_result_valid) begin
      gold_read.dec_ctx_result = '0;
      gate_read.dec_ctx_result = '0;
    end
    if (!gold.dec_cb_release_valid) begin
      gold_read.dec_cb_release_words = '0;
      gate_read.dec_cb_release_words = '0;
    end
    if (!gold.dec_dma_out_req_valid) begin
      gold_read.dec_dma_out_req_addr  = '0;
      gate_read.dec_dma_out_req_addr  = '0;
      gold_read.dec_dma_out_req_beats = '0;
      gate_read.dec_dma_out_req_beats = '0;
    end
    if (!gold.dec_dma_out_valid) begin
      gold_read.dec_dma_out_data = '0;
      gate_read.dec_dma_out_data = '0;
      gold_read.dec_dma_out_strb = '0;
      gate_read.dec_dma_out_strb = '0;
      gold_read.dec_dma_out_last = 1'b0;
      gate_read.dec_dma_out_last = 1'b0;
    end
  end

  always_comb begin
    if (!init_q && rst_n) begin
      assert (gold_read == gate_read);
      assert (store_ok);
      assert (pointers_ok);
      assert (&queued_ok);
      assert (current_ok);
      assert (report_ok);
    end
  end

endmodule
