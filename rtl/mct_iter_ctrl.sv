// Iteration control of the decoder core
//
// Up to Q blocks decode at once, one on each context, and a block on context j
// owns the aligned group of segments that starts at segment j. The head shadow
// slot commits in order into the free group of its size with the most unfenced
// engines, and a skipped block takes no group and is reported at once. The
// contexts share the hard-decision store and one CRC and output unit, whose
// jobs run in posting order, and code block regions are released in commit
// order whatever order the blocks end in.
module mct_iter_ctrl
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso        = SisoMax,
    parameter  int unsigned AxiDataW       = 256,
    localparam int unsigned Segments       = pack_segments(NumSiso),
    localparam int unsigned SegmentEngines = NumSiso / Segments,
    localparam int unsigned ColumnRows     = ChunkRows / NumSiso,
    localparam int unsigned IndexW         = (ColumnRows > 1) ? $clog2(ColumnRows) : 1,
    localparam int unsigned HdWordW        = $clog2(hd_words(NumSiso)),
    localparam int unsigned BlocksW        = $clog2(SegmentsMax + 1)
) (
    input logic clk,
    input logic rst_n,

    // Context unit
    input logic ctx_dec_cfg_valid,
    input dec_cfg_t ctx_dec_cfg,
    input logic ctx_dec_pending,
    input logic [JobSlots-1:0] ctx_dec_abort,
    output logic dec_ctx_commit,
    output logic dec_ctx_result_valid,
    output dec_result_t dec_ctx_result,

    // Code block buffer region
    output logic dec_cb_release_valid,
    output logic [CbAddrW-1:0] dec_cb_release_words,

    // Output write client
    output logic dec_dma_out_req_valid,
    input logic dma_dec_out_req_ready,
    output logic [AddrW-1:0] dec_dma_out_req_addr,
    output logic [DmaBeatsW-1:0] dec_dma_out_req_beats,
    output logic dec_dma_out_valid,
    input logic dma_dec_out_ready,
    output logic [AxiDataW-1:0] dec_dma_out_data,
    output logic [AxiDataW/8-1:0] dec_dma_out_strb,
    output logic dec_dma_out_last,
    input logic dma_dec_out_rsp_valid,
    input logic [1:0] dma_dec_out_rsp_resp,

    // Fence and performance
    input logic [NumSiso-1:0] regs_dec_fence_mask,
    output logic [NumSiso-1:0] dec_regs_fence_ack,
    output logic dec_regs_perf_busy,
    output logic dec_regs_perf_block,
    output logic dec_regs_perf_idle_ready,
    output logic dec_regs_perf_idle_not_ready,
    output logic dec_regs_perf_drain_wait,
    output logic [BlocksW-1:0] dec_regs_perf_blocks,
    output logic [LaneCountW-1:0] dec_regs_perf_engines,

    // Decoder datapath, per context
    output dec_cfg_t [Segments-1:0] ctx_cfg,
    output logic [Segments-1:0] ctx_commit,
    output logic [Segments-1:0] tail_valid,
    output logic [Segments-1:0] half,
    output logic [Segments-1:0] issue_valid,
    output issue_t [Segments-1:0] issue,
    output logic [Segments-1:0] agu_init,
    output logic [Segments-1:0] agu_forward,
    input logic [Segments-1:0] pipe_idle,

    // Decoder datapath, per segment and engine
    output logic [Segments-1:0][SegmentW-1:0] seg_ctx,
    output logic [Segments-1:0] seg_owned,
    output logic [NumSiso-1:0] fence_mask,
    input logic [NumSiso-1:0] engine_idle,
    input logic [NumSiso-1:0] engine_busy,

    // Hard decisions from the write network
    input logic [1:0][NumSiso-1:0] hd_wr_en,
    input logic [1:0][NumSiso-1:0] hd_wr_bit,
    input logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word,
    input logic [1:0][NumSiso-1:0][IndexW-1:0] hd_wr_index
);

  localparam int unsigned SegmentBits = $clog2(SegmentEngines);
  localparam int unsigned OrderW = JobSlotW + 1;

  // Region size (floor((rows - 1)/G) + 1)·P of a block, with M/2 rows a sub-block or M for
  // the duo-binary code
  function automatic logic [CbAddrW-1:0] region_words(
      code_e code, logic [KW-1:0] m, logic [LaneCountW-1:0] p, logic [GroupLogW-1:0] group_log);
    logic [KW-1:0] rows;
    rows = (code == CODE_DB) ? m : (m >> 1);
    return CbAddrW'((((rows - 1'b1) >> (SegmentBits + int'(group_log))) + 1'b1) * KW'(p));
  endfunction

  function automatic logic [KW-1:0] decisions(code_e code, logic [KW-1:0] steps);
    return (code == CODE_DB) ? (steps << 1) : steps;
  endfunction

  // Segments s of the group led by context j
  function automatic logic in_group(int unsigned segment, int unsigned lead,
                                    logic [GroupLogW-1:0] group_log);
    return (segment >= lead) && (segment < lead + (1 << group_log));
  endfunction

  // Abort bits, registered at the input
  logic [JobSlots-1:0] abort_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_seen_q <= '0;
    else abort_seen_q <= ctx_dec_abort;
  end

  // Blocks
  logic [Segments-1:0] block_commit;
  logic commit_buffer;
  logic [Segments-1:0][NumSiso-1:0] block_fence;
  logic [Segments-1:0] post_request;
  post_job_t [Segments-1:0] block_job;
  logic [Segments-1:0] post_grant;
  logic [Segments-1:0][1:0] block_hold;
  logic [Segments-1:0] block_verdict;
  logic [Segments-1:0] retire;
  logic [Segments-1:0] retire_ok;
  block_status_t [Segments-1:0] status;
  logic verdict_valid;
  logic [SegmentW-1:0] verdict_ctx;
  logic verdict_crc_pass;
  logic verdict_stable;

  for (genvar j = 0; j < Segments; j++) begin : g_block
    mct_iter_block #(
        .NumSiso(NumSiso),
        .Context(j)
    ) u_block (
        .clk              (clk),
        .rst_n            (rst_n),
        .commit           (block_commit[j]),
        .commit_cfg       (ctx_dec_cfg),
        .commit_buffer    (commit_buffer),
        .abort_seen       (abort_seen_q),
        .global_fence_mask(regs_dec_fence_mask),
        .fence_mask       (block_fence[j]),
        .cfg              (ctx_cfg[j]),
        .started          (ctx_commit[j]),
        .half             (half[j]),
        .issue_valid      (issue_valid[j]),
        .issue            (issue[j]),
        .agu_init         (agu_init[j]),
        .agu_forward      (agu_forward[j]),
        .pipe_idle        (pipe_idle[j]),
        .post_request     (post_request[j]),
        .post_job         (block_job[j]),
        .post_grant       (post_grant[j]),
        .hold             (block_hold[j]),
        .verdict_valid    (block_verdict[j]),
        .verdict_crc_pass (verdict_crc_pass),
        .verdict_stable   (verdict_stable),
        .retire           (retire[j]),
        .retire_ok        (retire_ok[j]),
        .status           (status[j])
    );

    assign tail_valid[j] = ctx_commit[j];
    assign block_verdict[j] = verdict_valid && (verdict_ctx == SegmentW'(j));
  end

  // Segment owners
  always_comb begin
    seg_owned = '0;
    seg_ctx   = '0;
    for (int segment = 0; segment < Segments; segment++) begin
      for (int j = 0; j < Segments; j++) begin
        if (status[j].active && in_group(segment, j, ctx_cfg[j].group_log)) begin
          seg_owned[segment] = 1'b1;
          seg_ctx[segment]   = SegmentW'(j);
        end
      end
    end
  end

  // Group for the head slot: aligned, free, with an unfenced engine under the applied mask,
  // and the most unfenced engines of those (lowest lead on a tie)
  logic skipped;
  logic group_found;
  logic [SegmentW-1:0] group_lead;
  logic [Segments-1:0][LaneCountW-1:0] seg_unfenced;

  assign skipped = ctx_dec_cfg.skip || abort_seen_q[ctx_dec_cfg.slot];

  always_comb begin
    for (int segment = 0; segment < Segments; segment++) begin
      seg_unfenced[segment] = '0;
      for (int engine = 0; engine < SegmentEngines; engine++) begin
        if (!regs_dec_fence_mask[segment*SegmentEngines+engine]) begin
          seg_unfenced[segment] = seg_unfenced[segment] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic [LaneCountW-1:0] best;
    group_found = 1'b0;
    group_lead = '0;
    best = '0;
    for (int lead = 0; lead < Segments; lead++) begin
      logic aligned;
      logic free;
      logic [LaneCountW-1:0] unfenced;
      aligned = ((lead & ((1 << ctx_dec_cfg.group_log) - 1)) == 0) &&
          (lead + (1 << ctx_dec_cfg.group_log) <= Segments);
      free = 1'b1;
      unfenced = '0;
      for (int segment = 0; segment < Segments; segment++) begin
        if (in_group(segment, lead, ctx_dec_cfg.group_log)) begin
          if (seg_owned[segment]) free = 1'b0;
          unfenced = unfenced + seg_unfenced[segment];
        end
      end
      if (aligned && free && (unfenced > best)) begin
        group_found = 1'b1;
        group_lead = SegmentW'(lead);
        best = unfenced;
      end
    end
  end

  // Commit and posting. Context posts win over the report of a skipped head slot, lowest
  // context first, and a block commits only while the post unit has room, as a report does.
  logic post_ready;
  logic order_full;
  logic report_grant;
  logic commit_block;
  logic commit_report;

  always_comb begin
    logic taken;
    taken = !post_ready;
    for (int j = 0; j < Segments; j++) begin
      post_grant[j] = post_request[j] && !taken;
      if (post_request[j]) taken = 1'b1;
    end
    report_grant = !taken;
  end

  assign commit_report  = ctx_dec_cfg_valid && skipped && report_grant && !order_full;
  assign commit_block   = ctx_dec_cfg_valid && !skipped && group_found && post_ready && !order_full;
  assign dec_ctx_commit = commit_block || commit_report;

  for (genvar j = 0; j < Segments; j++) begin : g_commit
    assign block_commit[j] = commit_block && (group_lead == SegmentW'(j));
  end

  // First buffer of a block: the one its segments hold less, otherwise the one the lead
  // segment did not write last, so a whole-array block alternates as one block would
  logic [Segments-1:0][1:0] post_hold;
  logic [Segments-1:0] last_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_buffer_q <= '0;
    end else begin
      for (int segment = 0; segment < Segments; segment++) begin
        if (seg_owned[segment]) last_buffer_q[segment] <= status[seg_ctx[segment]].buffer;
      end
    end
  end

  always_comb begin
    logic [SegmentW:0] held0;
    logic [SegmentW:0] held1;
    logic lead_buffer;
    held0 = '0;
    held1 = '0;
    lead_buffer = 1'b0;
    for (int segment = 0; segment < Segments; segment++) begin
      if (in_group(segment, int'(group_lead), ctx_dec_cfg.group_log)) begin
        held0 = held0 + (SegmentW + 1)'(post_hold[segment][0]);
        held1 = held1 + (SegmentW + 1)'(post_hold[segment][1]);
      end
      if (group_lead == SegmentW'(segment)) lead_buffer = last_buffer_q[segment];
    end
    // commit_buffer is the buffer written last, so the block first writes the other one
    if (held0 != held1) commit_buffer = (held0 < held1);
    else commit_buffer = lead_buffer;
  end

  // Holds of each block's own segments
  always_comb begin
    for (int j = 0; j < Segments; j++) begin
      block_hold[j] = '0;
      for (int segment = 0; segment < Segments; segment++) begin
        if (in_group(segment, j, ctx_cfg[j].group_log)) begin
          block_hold[j] = block_hold[j] | post_hold[segment];
        end
      end
    end
  end

  // Post unit
  logic post_push;
  post_job_t post_job;
  logic store_rd_en;
  logic [HdWordW-1:0] store_rd_word;
  logic [1:0][1:0][NumSiso-1:0][ColumnRows-1:0] store_rd_data;
  logic post_idle;

  always_comb begin
    post_push = commit_report;
    post_job = '{
        kind: POST_REPORT,
        ctx: '0,
        group_log: ctx_dec_cfg.group_log,
        aborted: abort_seen_q[ctx_dec_cfg.slot],
        buffer: 1'b0,
        k: decisions(ctx_dec_cfg.code, ctx_dec_cfg.k),
        p: ctx_dec_cfg.p,
        m: decisions(ctx_dec_cfg.code, ctx_dec_cfg.m),
        poly: ctx_dec_cfg.crc_poly,
        crc_checked: 1'b0,
        need_crc: 1'b0,
        compare: 1'b0,
        crc_pass: 1'b0,
        iterations: '0,
        slot: ctx_dec_cfg.slot,
        out_addr: ctx_dec_cfg.out_addr
    };
    for (int j = 0; j < Segments; j++) begin
      if (post_grant[j]) begin
        post_push = 1'b1;
        post_job  = block_job[j];
      end
    end
  end

  // Each bank writes the buffer of the block that owns its segment
  logic [NumSiso-1:0] hd_wr_buffer;

  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      hd_wr_buffer[engine] = status[seg_ctx[engine/SegmentEngines]].buffer;
    end
  end

  mct_iter_hd_store #(
      .NumSiso(NumSiso)
  ) u_hd_store (
      .clk      (clk),
      .wr_buffer(hd_wr_buffer),
      .wr_en    (hd_wr_en),
      .wr_bit   (hd_wr_bit),
      .wr_word  (hd_wr_word),
      .wr_index (hd_wr_index),
      .rd_en    (store_rd_en),
      .rd_word  (store_rd_word),
      .rd_data  (store_rd_data)
  );

  mct_iter_post #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_post (
      .clk                  (clk),
      .rst_n                (rst_n),
      .push                 (post_push),
      .push_job             (post_job),
      .push_ready           (post_ready),
      .hold                 (post_hold),
      .verdict_valid        (verdict_valid),
      .verdict_ctx          (verdict_ctx),
      .verdict_crc_pass     (verdict_crc_pass),
      .verdict_stable       (verdict_stable),
      .rd_en                (store_rd_en),
      .rd_word              (store_rd_word),
      .rd_data              (store_rd_data),
      .dec_dma_out_req_valid(dec_dma_out_req_valid),
      .dma_dec_out_req_ready(dma_dec_out_req_ready),
      .dec_dma_out_req_addr (dec_dma_out_req_addr),
      .dec_dma_out_req_beats(dec_dma_out_req_beats),
      .dec_dma_out_valid    (dec_dma_out_valid),
      .dma_dec_out_ready    (dma_dec_out_ready),
      .dec_dma_out_data     (dec_dma_out_data),
      .dec_dma_out_strb     (dec_dma_out_strb),
      .dec_dma_out_last     (dec_dma_out_last),
      .dma_dec_out_rsp_valid(dma_dec_out_rsp_valid),
      .dma_dec_out_rsp_resp (dma_dec_out_rsp_resp),
      .result_valid         (dec_ctx_result_valid),
      .result               (dec_ctx_result),
      .idle                 (post_idle)
  );

  // Region releases in commit order. An entry is done when its block has posted its final
  // job or report, and a skipped block is done at its commit. A block reports before an
  // earlier block releases, so its job slot can come back before its entry leaves, and the
  // head slot waits while the table is full.
  logic [JobSlots-1:0][CbAddrW-1:0] order_words_q;
  logic [JobSlots-1:0] order_done_q;
  logic [OrderW-1:0] order_head_q;
  logic [OrderW-1:0] order_tail_q;
  logic [Segments-1:0][JobSlotW-1:0] order_index_q;
  logic [JobSlotW-1:0] head_index;
  logic [JobSlotW-1:0] tail_index;
  logic order_empty;

  assign head_index  = order_head_q[JobSlotW-1:0];
  assign tail_index  = order_tail_q[JobSlotW-1:0];
  assign order_empty = (order_head_q == order_tail_q);
  assign order_full  = (order_head_q == {!order_tail_q[JobSlotW], tail_index});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_done_q <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      for (int j = 0; j < Segments; j++) begin
        if (retire[j]) order_done_q[order_index_q[j]] <= 1'b1;
      end
      if (dec_ctx_commit) begin
        order_done_q[tail_index] <= commit_report;
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (dec_cb_release_valid) order_head_q <= order_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_ctx_commit) begin
      order_words_q[tail_index] <=
          region_words(ctx_dec_cfg.code, ctx_dec_cfg.m, ctx_dec_cfg.p, ctx_dec_cfg.group_log);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_index_q <= '0;
    end else begin
      for (int j = 0; j < Segments; j++) begin
        if (block_commit[j]) order_index_q[j] <= tail_index;
      end
    end
  end

  assign dec_cb_release_valid = !order_empty && order_done_q[head_index];
  assign dec_cb_release_words = order_words_q[head_index];

  // Effective fence mask and acknowledge. An engine outside every running block follows
  // the applied mask a cycle late, as the whole array did between blocks.
  logic [NumSiso-1:0] global_fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) global_fence_q <= '0;
    else global_fence_q <= regs_dec_fence_mask;
  end

  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      logic owned;
      logic owner_fenced;
      owned = seg_owned[engine/SegmentEngines];
      owner_fenced = block_fence[seg_ctx[engine/SegmentEngines]][engine];
      fence_mask[engine] = owned ? owner_fenced : global_fence_q[engine];
      dec_regs_fence_ack[engine] = global_fence_q[engine] && engine_idle[engine] &&
          (!owned || owner_fenced);
    end
  end

  // Performance
  logic head_ready;
  logic [BlocksW-1:0] running_blocks;
  logic [LaneCountW-1:0] busy_engines;

  assign head_ready = ctx_dec_cfg_valid && !skipped;

  always_comb begin
    running_blocks = '0;
    for (int j = 0; j < Segments; j++) begin
      if (status[j].active) running_blocks = running_blocks + 1'b1;
    end
    busy_engines = '0;
    for (int engine = 0; engine < NumSiso; engine++) begin
      if (engine_busy[engine]) busy_engines = busy_engines + 1'b1;
    end
  end

  assign dec_regs_perf_busy = (running_blocks != '0);
  assign dec_regs_perf_block = |retire_ok;
  assign dec_regs_perf_idle_ready = head_ready && group_found;
  assign dec_regs_perf_idle_not_ready = !ctx_dec_cfg_valid && ctx_dec_pending && !(&seg_owned);
  assign dec_regs_perf_drain_wait = head_ready && !group_found;
  assign dec_regs_perf_blocks = running_blocks;
  assign dec_regs_perf_engines = busy_engines;

  /* verilator lint_off UNUSEDSIGNAL */
  // The post unit drains on its own; its idle flag is kept for the checker
  logic unused_post_idle;
  assign unused_post_idle = post_idle;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
