// Block ownership, result and release order, and store interlocks of the iteration control
module mct_iter_ctrl_checker
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso        = SisoMax,
    // Worst cycles from an output write request to its B response, stalls included
    parameter  int unsigned MemoryLatency  = 400,
    localparam int unsigned Segments       = pack_segments(NumSiso),
    localparam int unsigned SegmentEngines = NumSiso / Segments,
    localparam int unsigned ColumnRows     = ChunkRows / NumSiso,
    localparam int unsigned IndexW         = (ColumnRows > 1) ? $clog2(ColumnRows) : 1,
    localparam int unsigned Words          = hd_words(NumSiso),
    localparam int unsigned HdWordW        = $clog2(Words)
) (
    input logic clk,
    input logic rst_n,

    // The checker reads a few fields of the shared structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ctx_dec_cfg_valid,
    input logic dec_ctx_commit,
    input dec_cfg_t ctx_dec_cfg,
    input logic [JobSlots-1:0] ctx_dec_abort,
    input logic dec_ctx_result_valid,
    input dec_result_t dec_ctx_result,
    input logic dec_cb_release_valid,
    input logic [CbAddrW-1:0] dec_cb_release_words,
    input logic [NumSiso-1:0] regs_dec_fence_mask,
    input logic [NumSiso-1:0] dec_regs_fence_ack,
    input logic dec_dma_out_req_valid,
    input logic dma_dec_out_req_ready,
    input logic dma_dec_out_rsp_valid,

    input dec_cfg_t [Segments-1:0] ctx_cfg,
    input logic [Segments-1:0] issue_valid,
    input logic [Segments-1:0] seg_owned,
    input logic [Segments-1:0][SegmentW-1:0] seg_ctx,
    input logic [NumSiso-1:0] fence_mask,

    input logic [1:0][NumSiso-1:0] hd_wr_en,
    input logic [1:0][NumSiso-1:0] hd_wr_bit,
    input logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word,
    input logic [1:0][NumSiso-1:0][IndexW-1:0] hd_wr_index,
    input logic [NumSiso-1:0] hd_wr_buffer,

    input logic [Segments-1:0][1:0] post_hold,
    input logic post_push,
    input post_job_t post_job,
    input logic post_ready,
    input logic verdict_valid,
    input logic [SegmentW-1:0] verdict_ctx,
    input logic verdict_stable,
    input block_status_t [Segments-1:0] status,
    input logic [Segments-1:0] block_commit,
    input logic commit_report,
    input logic [Segments-1:0][NumSiso-1:0] block_fence,
    input logic [Segments-1:0] retire
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Depth = 16;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CtxSlots = 1 << SegmentW;

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  function automatic logic covers(int unsigned segment, int unsigned lead,
                                  logic [GroupLogW-1:0] group_log);
    return (segment >= lead) && (segment < lead + (1 << group_log));
  endfunction

  function automatic logic [NumSiso-1:0] group_engines(int unsigned lead,
                                                       logic [GroupLogW-1:0] group_log);
    logic [NumSiso-1:0] engines;
    for (int engine = 0; engine < NumSiso; engine++) begin
      engines[engine] = covers(engine / SegmentEngines, lead, group_log);
    end
    return engines;
  endfunction

  // Abort bits one cycle late, as the decoder samples them
  logic [JobSlots-1:0] abort_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_seen_q <= '0;
    else abort_seen_q <= ctx_dec_abort;
  end

  // Every committed block reports exactly once. Slots are unique among blocks that have not
  // reported, so blocks are followed by slot.
  logic [JobSlots-1:0] outstanding_q;
  logic [JobSlots-1:0] finished_q;
  logic [JobSlots-1:0] aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      finished_q <= '0;
    end else begin
      if (dec_ctx_result_valid) outstanding_q[dec_ctx_result.slot] <= 1'b0;
      if (dec_ctx_commit) begin
        outstanding_q[ctx_dec_cfg.slot] <= 1'b1;
        finished_q[ctx_dec_cfg.slot] <= 1'b0;
      end
      // A skipped block posts its report in its commit cycle
      if (post_push && (post_job.kind != POST_CHECK)) finished_q[post_job.slot] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_commit |-> !outstanding_q[ctx_dec_cfg.slot])
  else $error("slot committed while its previous block has not reported");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_result_valid |-> outstanding_q[dec_ctx_result.slot])
  else $error("result without a committed block, or reported twice");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_result_valid |-> finished_q[dec_ctx_result.slot])
  else $error("result of a block that posted no final job or report");

  for (genvar j = 0; j < Segments; j++) begin : g_running
    assert property (@(posedge clk) disable iff (!checks_on)
        status[j].running |-> outstanding_q[ctx_cfg[j].slot])
    else $error("result of a block that still runs");
  end

  // Regions are released in commit order, each once its block has finished, with the
  // region size of its group
  logic [JobSlotW-1:0] order_slot_q[Depth];
  logic [CbAddrW-1:0] order_words_q[Depth];
  logic order_finished_q[Depth];
  logic [PtrW-1:0] slot_entry_q[JobSlots];
  logic [PtrW:0] commits_q;
  logic [PtrW:0] releases_q;
  logic [CbAddrW-1:0] expect_words;

  always_comb begin
    int unsigned rows;
    int unsigned group;
    rows = (ctx_dec_cfg.code == CODE_DB) ? int'(ctx_dec_cfg.m) : int'(ctx_dec_cfg.m) / 2;
    group = SegmentEngines << ctx_dec_cfg.group_log;
    expect_words = CbAddrW'(((rows - 1) / group + 1) * int'(ctx_dec_cfg.p));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits_q  <= '0;
      releases_q <= '0;
    end else begin
      if (dec_ctx_commit) commits_q <= commits_q + 1'b1;
      if (dec_cb_release_valid) releases_q <= releases_q + 1'b1;
    end
  end

  // A block's slot can be committed again before the block's region is released, so the
  // release follows the commit entry rather than the slot
  always_ff @(posedge clk) begin
    if (post_push && (post_job.kind != POST_CHECK)) begin
      order_finished_q[slot_entry_q[post_job.slot]] <= 1'b1;
    end
    if (dec_ctx_commit) begin
      order_slot_q[commits_q[PtrW-1:0]] <= ctx_dec_cfg.slot;
      order_words_q[commits_q[PtrW-1:0]] <= expect_words;
      order_finished_q[commits_q[PtrW-1:0]] <= commit_report;
      slot_entry_q[ctx_dec_cfg.slot] <= commits_q[PtrW-1:0];
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_cb_release_valid |-> (releases_q != commits_q))
  else $error("region released without a committed block");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_cb_release_valid |-> order_finished_q[releases_q[PtrW-1:0]])
  else $error("region released before its block, or out of commit order");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_cb_release_valid |-> (dec_cb_release_words == order_words_q[releases_q[PtrW-1:0]]))
  else $error("released region size differs from the size of the block's group");

  assert property (@(posedge clk) disable iff (!checks_on)
      (commits_q - releases_q) <= (PtrW + 1)'(JobSlots))
  else $error("more unreleased regions than job slots");

  // Commit into a free aligned group with the most unfenced engines
  logic [Segments-1:0] owned_by_running;
  logic [Segments-1:0] owners_many;
  logic expect_found;
  int unsigned expect_lead;
  int unsigned expect_unfenced;

  always_comb begin
    for (int segment = 0; segment < Segments; segment++) begin
      int unsigned owners;
      owners = 0;
      for (int j = 0; j < Segments; j++) begin
        if (status[j].active && covers(segment, j, ctx_cfg[j].group_log)) owners++;
      end
      owned_by_running[segment] = (owners != 0);
      owners_many[segment] = (owners > 1);
    end
  end

  always_comb begin
    int unsigned best;
    int unsigned span;
    expect_found = 1'b0;
    expect_lead = 0;
    best = 0;
    span = 1 << ctx_dec_cfg.group_log;
    for (int lead = 0; lead + span <= Segments; lead += span) begin
      logic free;
      int unsigned unfenced;
      free = 1'b1;
      unfenced = 0;
      for (int engine = 0; engine < NumSiso; engine++) begin
        if (covers(engine / SegmentEngines, lead, ctx_dec_cfg.group_log)) begin
          if (owned_by_running[engine/SegmentEngines]) free = 1'b0;
          if (!regs_dec_fence_mask[engine]) unfenced++;
        end
      end
      if (free && unfenced > best) begin
        expect_found = 1'b1;
        expect_lead = lead;
        best = unfenced;
      end
    end
    expect_unfenced = best;
  end

  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    assert property (@(posedge clk) disable iff (!checks_on) !owners_many[segment])
    else $error("two running blocks own one segment");

    assert property (@(posedge clk) disable iff (!checks_on)
        seg_owned[segment] == owned_by_running[segment])
    else $error("segment owner flag differs from the running blocks");
  end

  for (genvar j = 0; j < Segments; j++) begin : g_commit
    assert property (@(posedge clk) disable iff (!checks_on)
        block_commit[j] |-> expect_found && (expect_lead == j))
    else $error("block committed into a group that is not free or not the best one");
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      (dec_ctx_commit && !commit_report) |-> $onehot(
      block_commit
  ))
  else $error("commit onto no context or onto several");

  assert property (@(posedge clk) disable iff (!checks_on)
      (dec_ctx_commit && !commit_report) |-> ((1 << ctx_dec_cfg.group_log) <= Segments))
  else $error("group size of the head slot larger than the array");

  // Decision writes land only in segments of a running block, never in a held buffer and
  // never past the block's own chunks, so two running blocks never write one word of a
  // column. A chunk of a group-G block holds 16·G/S rows of a sub-block.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned decision_words(dec_cfg_t cfg);
    int unsigned rows;
    int unsigned chunk_rows;
    rows = (cfg.code == CODE_DB) ? int'(cfg.m) : int'(cfg.m) / 2;
    chunk_rows = ColumnRows * (SegmentEngines << cfg.group_log);
    return ((rows + chunk_rows - 1) / chunk_rows) * int'(cfg.p);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_hd_bank
    assert property (@(posedge clk) disable iff (!checks_on)
        (hd_wr_en[0][bank] || hd_wr_en[1][bank]) |->
        seg_owned[bank/SegmentEngines] &&
        !post_hold[bank/SegmentEngines][hd_wr_buffer[bank]])
    else $error("hard decision written outside a running block or into a held buffer");

    for (genvar half = 0; half < 2; half++) begin : g_half
      assert property (@(posedge clk) disable iff (!checks_on)
          hd_wr_en[half][bank] |-> (int'(hd_wr_word[half][bank]) < decision_words(
          ctx_cfg[seg_ctx[bank/SegmentEngines]]
      )))
      else $error("hard decision written past the words of its block");
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on) post_push |-> post_ready)
  else $error("post unit overrun");

  // Written blocks wait for their write response in a queue of PostDepth entries
  logic [$clog2(PostDepth+2)-1:0] writes_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= '0;
    end else begin
      writes_open_q <= writes_open_q + (dec_dma_out_req_valid && dma_dec_out_req_ready) -
          dma_dec_out_rsp_valid;
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      dma_dec_out_rsp_valid |-> (writes_open_q != '0))
  else $error("output write response without a request");

  assert property (@(posedge clk) disable iff (!checks_on) writes_open_q <= ($clog2(
      PostDepth + 2
  ))'(PostDepth))
  else $error("more output writes waiting for a response than the result queue holds");

  // Verdicts answer posted checks of their context, and no constituent-2 half runs while
  // one is owed
  assert property (@(posedge clk) disable iff (!checks_on)
      verdict_valid |-> status[verdict_ctx].verdict_pending ||
      (status[verdict_ctx].stale_verdicts != '0))
  else $error("CRC verdict nobody waits for");

  for (genvar j = 0; j < Segments; j++) begin : g_block
    assert property (@(posedge clk) disable iff (!checks_on)
        (issue_valid[j] && status[j].half) |-> !status[j].verdict_pending)
    else $error("constituent-2 half-iteration started before the CRC verdict");

    assert property (@(posedge clk) disable iff (!checks_on)
        status[j].seq_busy |->
        (status[j].iterations >= IterW'(1)) && (status[j].iterations <= ctx_cfg[j].it_max))
    else $error("iteration count out of range");
  end

  // Stability compare of the reader against a compare of every write with the other
  // buffer, which is how the decisions are compared while they arrive
  typedef logic [1:0][NumSiso-1:0][ColumnRows-1:0] hd_word_t;

  hd_word_t shadow_q[2][Words];
  logic [1:0][NumSiso-1:0] write_differs;
  logic [CtxSlots-1:0] block_differs;
  logic [CtxSlots-1:0] written_changed_q;
  logic [CtxSlots-1:0] expect_compare_q;
  logic [CtxSlots-1:0] expect_stable_q;

  always_comb begin
    block_differs = '0;
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        write_differs[half][bank] = hd_wr_en[half][bank] &&
            (shadow_q[!hd_wr_buffer[bank]][hd_wr_word[half][bank]][half][bank]
                [hd_wr_index[half][bank]] != hd_wr_bit[half][bank]);
        if (write_differs[half][bank]) block_differs[seg_ctx[bank/SegmentEngines]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        if (hd_wr_en[half][bank]) begin
          shadow_q[hd_wr_buffer[bank]][hd_wr_word[half][bank]][half][bank]
              [hd_wr_index[half][bank]] <= hd_wr_bit[half][bank];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_changed_q <= '0;
    end else begin
      for (int j = 0; j < Segments; j++) begin
        if (status[j].wait_done) written_changed_q[j] <= 1'b0;
        else if (block_differs[j]) written_changed_q[j] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (post_push && (post_job.kind == POST_CHECK)) begin
      expect_compare_q[post_job.ctx] <= post_job.compare;
      expect_stable_q[post_job.ctx] <=
          !(written_changed_q[post_job.ctx] || block_differs[post_job.ctx]);
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      (post_push && post_job.compare) |->
      (post_job.kind == POST_CHECK) && (post_job.iterations >= IterW'(2)))
  else $error("stability compare outside a check job of iteration 2 or later");

  assert property (@(posedge clk) disable iff (!checks_on)
      (verdict_valid && (status[verdict_ctx].stale_verdicts == '0)) |->
      (verdict_stable == (expect_compare_q[verdict_ctx] && expect_stable_q[verdict_ctx])))
  else $error("stability verdict differs from the compare of the written decisions");

  // A block is aborted when its bit is seen at commit, or while it runs and no stop verdict
  // has passed
  logic [Segments-1:0] running_abort;
  logic [Segments-1:0] block_aborting;
  logic [Segments-1:0] block_active;

  always_comb begin
    for (int j = 0; j < Segments; j++) begin
      running_abort[j]  = status[j].running && !status[j].stop && abort_seen_q[ctx_cfg[j].slot];
      block_aborting[j] = status[j].aborting;
      block_active[j]   = status[j].active;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Segments; j++) begin
      if (running_abort[j]) aborted_q[ctx_cfg[j].slot] <= 1'b1;
    end
    if (dec_ctx_commit) aborted_q[ctx_dec_cfg.slot] <= abort_seen_q[ctx_dec_cfg.slot];
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      (post_push && (post_job.kind == POST_FINAL)) |-> !aborted_q[post_job.slot])
  else $error("output posted for an aborted block");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_result_valid |-> (dec_ctx_result.aborted == aborted_q[dec_ctx_result.slot]))
  else $error("aborted flag of a result does not match the abort bit");

  assert property (@(posedge clk) disable iff (!checks_on)
      (dec_ctx_result_valid && dec_ctx_result.aborted) |->
      (dec_ctx_result.iterations == '0) && !dec_ctx_result.crc_checked &&
      !dec_ctx_result.crc_pass && !dec_ctx_result.dma_error)
  else $error("aborted result with iterations or flags");

  // No fenced engine gets work after its acknowledge: a context issues steps only while
  // every acknowledged engine of its group is fenced in its own mask
  logic [NumSiso-1:0] acked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q <= '0;
    end else begin
      acked_q <= (acked_q | dec_regs_fence_ack) & regs_dec_fence_mask;
    end
  end

  for (genvar j = 0; j < Segments; j++) begin : g_fence
    assert property (@(posedge clk) disable iff (!checks_on) issue_valid[j] |-> ((group_engines(
        j, ctx_cfg[j].group_log
    ) & ~block_fence[j] & (acked_q | dec_regs_fence_ack)) == '0))
    else $error("step issued to an engine after its fence acknowledge");
  end

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_fence_engine
    assert property (@(posedge clk) disable iff (!checks_on)
        dec_regs_fence_ack[engine] |-> fence_mask[engine])
    else $error("acknowledge of an engine that its block still uses");
  end

  // Response bounds. A half-iteration runs ceil(P/U) passes of a lane's radix-4 steps, with
  // U the fewest unfenced engines the block has had in its group, and each pass may wait up
  // to a window before it starts. We double that for drains and fence changes. Every check
  // job, the final job and a skipped block's report can also wait behind a full post unit,
  // whose jobs read the decisions at most twice and may wait twice for the memory. For
  // example K = 128 on four unfenced engines, six iterations and stop=none gets 15,640
  // cycles in the large build, most of them for the post unit.
  localparam int unsigned CycleW = 32;
  localparam int unsigned PassGap = WindowR4;
  localparam int unsigned DrainCycles = ReadLatency + SisoOutLat + 2 * WindowR4 + 32;
  localparam int unsigned PostJobCycles = 2 * Words + 2 * MemoryLatency + 64;
  localparam int unsigned PostWaitCycles = (PostDepth + 1) * PostJobCycles;
  localparam int unsigned CommitSlack = 16;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned response_bound(dec_cfg_t cfg, int unsigned unfenced,
                                                 logic report);
    int unsigned rows;
    int unsigned passes;
    int unsigned half_cycles;
    int unsigned checks;
    if (report) return PostWaitCycles + MemoryLatency;
    rows = (cfg.code == CODE_DB) ? int'(cfg.m) : int'(cfg.m) / 2;
    passes = (int'(cfg.p) + unfenced - 1) / unfenced;
    half_cycles = passes * (rows + PassGap) + DrainCycles;
    checks = (cfg.stop == STOP_NONE) ? 0 : int'(cfg.it_max);
    return CommitSlack + 4 * int'(cfg.it_max) * half_cycles + (checks + 2) * PostWaitCycles +
        MemoryLatency;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned unfenced_in(logic [NumSiso-1:0] mask, int unsigned lead,
                                              logic [GroupLogW-1:0] group_log);
    int unsigned count;
    count = $countones(group_engines(lead, group_log) & ~mask);
    return (count == 0) ? 1 : count;
  endfunction

  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] start_q[JobSlots];
  int unsigned fewest_q[JobSlots];
  dec_cfg_t slot_cfg_q[JobSlots];
  logic report_q[JobSlots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Segments; j++) begin
      if (status[j].active && (unfenced_in(
              block_fence[j], j, ctx_cfg[j].group_log
          ) < fewest_q[ctx_cfg[j].slot])) begin
        fewest_q[ctx_cfg[j].slot] <= unfenced_in(block_fence[j], j, ctx_cfg[j].group_log);
      end
    end
    if (dec_ctx_commit) begin
      start_q[ctx_dec_cfg.slot] <= cycle_q;
      fewest_q[ctx_dec_cfg.slot] <= (expect_unfenced == 0) ? 1 : expect_unfenced;
      slot_cfg_q[ctx_dec_cfg.slot] <= ctx_dec_cfg;
      report_q[ctx_dec_cfg.slot] <= commit_report;
    end
  end

  for (genvar slot = 0; slot < JobSlots; slot++) begin : g_response
    assert property (@(posedge clk) disable iff (!checks_on)
        outstanding_q[slot] |-> ((cycle_q - start_q[slot]) <= CycleW'(response_bound(
        slot_cfg_q[slot], fewest_q[slot], report_q[slot]
    ))))
    else $error("block of slot %0d has not reported within its bound", slot);
  end

  // The head slot's group is chosen combinationally, so a ready head slot commits in the
  // cycle a free group with an unfenced engine shows. Only a full post unit or a full release
  // table holds it back. The post unit takes a job again within one job's time, and the
  // table frees an entry when its oldest block ends, within that block's bound above.
  logic head_ready;
  logic table_full;
  logic [CycleW-1:0] post_full_cycles_q;

  assign head_ready = ctx_dec_cfg_valid && !ctx_dec_cfg.skip && !abort_seen_q[ctx_dec_cfg.slot];
  assign table_full = ((commits_q - releases_q) == (PtrW + 1)'(JobSlots));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) post_full_cycles_q <= '0;
    else if (post_ready) post_full_cycles_q <= '0;
    else post_full_cycles_q <= post_full_cycles_q + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      (head_ready && expect_found && post_ready && !table_full) |->
      (dec_ctx_commit && !commit_report))
  else $error("ready head slot not committed although a free group of its size exists");

  assert property (@(posedge clk) disable iff (!checks_on)
      post_full_cycles_q <= CycleW'(PostJobCycles))
  else $error("post unit full for longer than one job");

  // Aborts of a running block and of a retiring one
  logic [JobSlots-1:0] retiring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retiring_q <= '0;
    end else begin
      if (dec_ctx_result_valid) retiring_q[dec_ctx_result.slot] <= 1'b0;
      if (post_push && (post_job.kind == POST_FINAL)) retiring_q[post_job.slot] <= 1'b1;
    end
  end

  abort_decode_active :
  cover property (@(posedge clk) disable iff (!checks_on) |(running_abort & ~block_aborting));

  abort_decode_retiring :
  cover property (@(posedge clk) disable iff (!checks_on)
      |(ctx_dec_abort & ~abort_seen_q & retiring_q));

  // Fences while a block runs. The small build cannot fence four engines, since that is all
  // of them.
  logic [LaneCountW:0] fenced_count;
  logic any_running;
  logic fence_kept;

  always_comb begin
    fence_kept = 1'b0;
    for (int j = 0; j < Segments; j++) begin
      if (status[j].running && ((group_engines(
              j, ctx_cfg[j].group_log
          ) & ~regs_dec_fence_mask) == '0)) begin
        fence_kept = 1'b1;
      end
    end
  end

  assign fenced_count = (LaneCountW + 1)'($countones(regs_dec_fence_mask));
  assign any_running  = |seg_owned;

  fence_one_engine :
  cover property (@(posedge clk) disable iff (!checks_on) any_running && (fenced_count == 6'd1));
  fence_four_engines :
  cover property (@(posedge clk) disable iff (!checks_on)
      any_running && (NumSiso > 4) && (fenced_count == 6'd4));
  fence_all_but_one :
  cover property (@(posedge clk) disable iff (!checks_on)
      any_running && (fenced_count == (LaneCountW + 1)'(NumSiso - 1)));

  // Packing
  two_blocks_at_once :
  cover property (@(posedge clk) disable iff (!checks_on) ($countones(block_active) >= 2));
  every_context_busy :
  cover property (@(posedge clk) disable iff (!checks_on) (&block_active));
  report_beside_running_block :
  cover property (@(posedge clk) disable iff (!checks_on) commit_report && any_running);
  release_after_later_block :
  cover property (@(posedge clk) disable iff (!checks_on)
      post_push && (post_job.kind == POST_FINAL) && (releases_q != commits_q) &&
      (post_job.slot != order_slot_q[releases_q[PtrW-1:0]]));
  whole_array_waits :
  cover property (@(posedge clk) disable iff (!checks_on)
      ctx_dec_cfg_valid && ((1 << ctx_dec_cfg.group_log) == Segments) && any_running);
  fence_kept_by_block :
  cover property (@(posedge clk) disable iff (!checks_on) fence_kept);

  // Lanes and block sizes of the blocks committed to the array
  logic block_commit_any;

  assign block_commit_any = |block_commit;

  // Blocks at once, group sizes, and fences and aborts inside packed groups
  logic [Segments-1:0] packed_ctx;
  logic [Segments-1:0][NumSiso-1:0] block_fence_q;
  logic [Segments-1:0] running_q;
  logic packed_fence_applied;
  logic last_packed_q;
  int unsigned commit_group;

  always_comb begin
    packed_fence_applied = 1'b0;
    for (int j = 0; j < Segments; j++) begin
      packed_ctx[j] = ((1 << ctx_cfg[j].group_log) < Segments);
      if (status[j].running && running_q[j] && packed_ctx[j] && ((group_engines(
              j, ctx_cfg[j].group_log
          ) & (block_fence[j] ^ block_fence_q[j])) != '0)) begin
        packed_fence_applied = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_fence_q <= '0;
      running_q <= '0;
      last_packed_q <= 1'b0;
    end else begin
      block_fence_q <= block_fence;
      for (int j = 0; j < Segments; j++) running_q[j] <= status[j].running;
      if (block_commit_any) last_packed_q <= ((1 << ctx_dec_cfg.group_log) < Segments);
    end
  end

  assign commit_group = SegmentEngines << ctx_dec_cfg.group_log;

  running_blocks_1 :
  cover property (@(posedge clk) disable iff (!checks_on) ($countones(block_active) == 1));
  running_blocks_2 :
  cover property (@(posedge clk) disable iff (!checks_on) ($countones(block_active) == 2));
  running_blocks_3 :
  cover property (@(posedge clk) disable iff (!checks_on) ($countones(block_active) == 3));
  running_blocks_4 :
  cover property (@(posedge clk) disable iff (!checks_on) ($countones(block_active) == 4));
  decode_g2 :
  cover property (@(posedge clk) disable iff (!checks_on) block_commit_any && (commit_group == 2));
  decode_g4 :
  cover property (@(posedge clk) disable iff (!checks_on) block_commit_any && (commit_group == 4));
  decode_g8 :
  cover property (@(posedge clk) disable iff (!checks_on) block_commit_any && (commit_group == 8));
  decode_g16 :
  cover property (@(posedge clk) disable iff (!checks_on) block_commit_any && (commit_group == 16));
  fence_in_packed_group :
  cover property (@(posedge clk) disable iff (!checks_on) packed_fence_applied);
  abort_packed_block :
  cover property (@(posedge clk) disable iff (!checks_on)
      |(running_abort & ~block_aborting & packed_ctx));
  whole_array_after_packed :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && ((1 << ctx_dec_cfg.group_log) == Segments) && last_packed_q);

  decode_p1 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(1)));
  decode_p2 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(2)));
  decode_p3 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(3)));
  decode_p4 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(4)));
  decode_p5 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(5)));
  decode_p6 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(6)));
  decode_p7 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(7)));
  decode_p8 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(8)));
  decode_p9 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(9)));
  decode_p10 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(10)));
  decode_p11 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(11)));
  decode_p12 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(12)));
  decode_p13 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(13)));
  decode_p14 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(14)));
  decode_p15 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(15)));
  decode_p16 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.p == LaneCountW'(16)));
  decode_k40 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.code == CODE_LTE) && (ctx_dec_cfg.k == KW'(40)));
  decode_k6104 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.code == CODE_LTE) && (ctx_dec_cfg.k == KW'(6104)));
  decode_k6144 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.code == CODE_LTE) && (ctx_dec_cfg.k == KW'(6144)));

  duo_binary_block :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.code == CODE_DB));
  duo_binary_one_lane :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.code == CODE_DB) && (ctx_dec_cfg.p == LaneCountW'(1)));
  duo_binary_n2400 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit_any && (ctx_dec_cfg.code == CODE_DB) && (ctx_dec_cfg.k == KW'(2400)));
  duo_binary_early_stop :
  cover property (@(posedge clk) disable iff (!checks_on)
      verdict_valid && (status[verdict_ctx].stale_verdicts == '0) &&
      !status[verdict_ctx].stop && (ctx_cfg[verdict_ctx].code == CODE_DB) && verdict_stable);

endmodule

bind mct_iter_ctrl mct_iter_ctrl_checker #(.NumSiso(NumSiso)) u_iter_ctrl_checker (.*);
