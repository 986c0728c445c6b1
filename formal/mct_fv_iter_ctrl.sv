// Proof and simulation harness for commit, region release and report of mct_iter_ctrl
module mct_fv_iter_ctrl
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter int unsigned NumSiso = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
`ifdef FORMAL
    ,
    input logic [63:0] stim_more
`endif
);

  localparam int unsigned AxiDataW = 128;
  localparam int unsigned Segments = pack_segments(NumSiso);
  localparam int unsigned SegmentEngines = NumSiso / Segments;
  localparam int unsigned ColumnRows = ChunkRows / NumSiso;
  localparam int unsigned IndexW = (ColumnRows > 1) ? $clog2(ColumnRows) : 1;
  localparam int unsigned HdWordW = $clog2(hd_words(NumSiso));
  localparam int unsigned EnginesW = $clog2(NumSiso + 1);
  localparam int unsigned OrderW = JobSlotW + 1;
  localparam int unsigned WritesW = $clog2(PostDepth + 2);

  // The Verilator run draws the second stimulus word itself
`ifndef FORMAL
  logic [63:0] stim_more;

  always @(negedge clk) stim_more = {$urandom(), $urandom()};
`endif

  function automatic logic covers(int unsigned segment, int unsigned lead,
                                  logic [GroupLogW-1:0] group_log);
    return (segment >= lead) && (segment < lead + (1 << group_log));
  endfunction

  // Reports owed, by job table slot
  logic [JobSlots-1:0] owed_q;

  // Head shadow slot. The context unit offers a slot again only after its block reported.
  dec_cfg_t head;
  logic head_valid;

  always_comb begin
    head = '0;
    head.code = code_e'(stim[1]);
    head.skip = stim[2] && stim[3] && stim[52];
    head.slot = stim[6:4];
    head.group_log = stim[8:7];
    head.p = stim[13:9];
    head.stop = stim[15:14];
    head.crc = stim[17:16];
    head.it_min = stim_more[3:0];
    head.it_max = stim_more[7:4];
    head.k = stim_more[20:8];
    head.m = stim_more[33:21];
    head.windows = WindowsW'(stim_more[35:34]) + 1'b1;
    head.last_window_r4 = 5'(stim_more[39:36]) + 5'd1;
    head.crc_poly = CrcW'(stim_more[63:40]);
`ifndef FORMAL
    // Short and consistent blocks in simulation (K = P·M), so that the decision reader
    // and the output beats agree and many blocks end in a run
    head.p = LaneCountW'(stim[10:9]) + 1'b1;
    head.m = KW'({stim_more[12:8], 3'b000}) + KW'(8);
    head.k = KW'(head.p) * head.m;
    head.it_max = stim_more[5:4];
`endif
  end

  assign head_valid = stim[0] && !owed_q[head.slot];

  // Aborts come in rare bursts, and the fence register changes rarely
  logic [JobSlots-1:0] abort;
  logic [NumSiso-1:0] fence_q;

  assign abort = stim[25:18] & {JobSlots{&stim[35:26]}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fence_q <= '0;
    else if (&stim[40:36]) fence_q <= NumSiso'({stim_more[63:52], stim[44:41]});
  end

  // Write responses only for requests sent
  logic [WritesW-1:0] writes_open_q;
  logic request_fire;
  logic response;

  assign response = stim[47] && (writes_open_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_open_q <= '0;
    else writes_open_q <= writes_open_q + WritesW'(request_fire) - WritesW'(response);
  end

  // Decision writes, for the Verilator run
  logic [1:0][NumSiso-1:0] hd_wr_en;
  logic [1:0][NumSiso-1:0] hd_wr_bit;
  logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word;
  logic [1:0][NumSiso-1:0][IndexW-1:0] hd_wr_index;

  always_comb begin
    hd_wr_en  = stim[55:48];
    hd_wr_bit = stim[63:56];
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        hd_wr_word[half][bank]  = HdWordW'(stim_more[8*half+2*bank+:8] & 8'h0f);
        hd_wr_index[half][bank] = IndexW'(stim_more[3*half+bank+:IndexW]);
      end
    end
  end

  logic dec_ctx_commit;
  logic result_valid;
  dec_result_t result;
  logic release_valid;
  logic [CbAddrW-1:0] release_words;
  logic out_req_valid;
  logic out_req_ready;
  logic out_valid;
  logic out_ready;
  logic [NumSiso-1:0] fence_ack;
  dec_cfg_t [Segments-1:0] ctx_cfg;
  logic [Segments-1:0][SegmentW-1:0] seg_ctx;
  logic [Segments-1:0] seg_owned;

  /* verilator lint_off PINCONNECTEMPTY */
  mct_iter_ctrl #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_ctrl (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctx_dec_cfg_valid           (head_valid),
      .ctx_dec_cfg                 (head),
      .ctx_dec_pending             (stim[16]),
      .ctx_dec_abort               (abort),
      .dec_ctx_commit              (dec_ctx_commit),
      .dec_ctx_result_valid        (result_valid),
      .dec_ctx_result              (result),
      .dec_cb_release_valid        (release_valid),
      .dec_cb_release_words        (release_words),
      .dec_dma_out_req_valid       (out_req_valid),
      .dma_dec_out_req_ready       (out_req_ready),
      .dec_dma_out_req_addr        (),
      .dec_dma_out_req_beats       (),
      .dec_dma_out_valid           (out_valid),
      .dma_dec_out_ready           (out_ready),
      .dec_dma_out_data            (),
      .dec_dma_out_strb            (),
      .dec_dma_out_last            (),
      .dma_dec_out_rsp_valid       (response),
      .dma_dec_out_rsp_resp        (stim[61:60]),
      .regs_dec_fence_mask         (fence_q),
      .dec_regs_fence_ack          (fence_ack),
      .dec_regs_perf_busy          (),
      .dec_regs_perf_block         (),
      .dec_regs_perf_idle_ready    (),
      .dec_regs_perf_idle_not_ready(),
      .dec_regs_perf_drain_wait    (),
      .dec_regs_perf_blocks        (),
      .dec_regs_perf_engines       (),
      .ctx_cfg                     (ctx_cfg),
      .ctx_commit                  (),
      .tail_valid                  (),
      .half                        (),
      .issue_valid                 (),
      .issue                       (),
      .agu_init                    (),
      .agu_forward                 (),
      .pipe_idle                   (Segments'({stim_more[51:48], stim[46:45]})),
      .seg_ctx                     (seg_ctx),
      .seg_owned                   (seg_owned),
      .fence_mask                  (),
      .engine_idle                 (stim[59:56]),
      .engine_busy                 (stim[51:48]),
      .hd_wr_en                    (hd_wr_en),
      .hd_wr_bit                   (hd_wr_bit),
      .hd_wr_word                  (hd_wr_word),
      .hd_wr_index                 (hd_wr_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_req_ready = stim[62];
  assign out_ready = stim[63];
  assign request_fire = out_req_valid && out_req_ready;

  // Internal events of iteration control
  block_status_t [Segments-1:0] status;
  logic [Segments-1:0] block_commit;
  logic post_push;
  post_job_t post_job;

  assign status = u_ctrl.status;
  assign block_commit = u_ctrl.block_commit;
  assign post_push = u_ctrl.post_push;
  assign post_job = u_ctrl.post_job;

  logic [JobSlots-1:0] abort_seen_q;
  logic skipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_seen_q <= '0;
    else abort_seen_q <= abort;
  end

  assign skipped = head.skip || abort_seen_q[head.slot];

  // Group exclusivity
  logic [Segments-1:0][SegmentW:0] owners;
  logic [Segments-1:0][SegmentW-1:0] owner;
  logic owners_ok;

  always_comb begin
    owners_ok = 1'b1;
    for (int segment = 0; segment < Segments; segment++) begin
      owners[segment] = '0;
      owner[segment]  = '0;
      for (int j = 0; j < Segments; j++) begin
        if (status[j].active && covers(segment, j, ctx_cfg[j].group_log)) begin
          owners[segment] = owners[segment] + 1'b1;
          owner[segment]  = SegmentW'(j);
        end
      end
      owners_ok = owners_ok && (owners[segment] <= 1) &&
          (seg_owned[segment] == (owners[segment] != '0)) &&
          (!seg_owned[segment] || (seg_ctx[segment] == owner[segment]));
    end
    for (int j = 0; j < Segments; j++) begin
      owners_ok = owners_ok && (!status[j].active ||
          (((j & ((1 << ctx_cfg[j].group_log) - 1)) == 0) &&
           (j + (1 << ctx_cfg[j].group_log) <= Segments)));
    end
  end

  // The group a block commits into: aligned, of its size, free, with an unfenced engine, and
  // of those the one with the most unfenced engines and then the lowest lead
  logic [Segments-1:0] lead_free;
  logic [Segments-1:0][EnginesW-1:0] lead_unfenced;
  logic commit_ok;

  always_comb begin
    for (int lead = 0; lead < Segments; lead++) begin
      lead_free[lead] = ((lead & ((1 << head.group_log) - 1)) == 0) &&
          (lead + (1 << head.group_log) <= Segments);
      lead_unfenced[lead] = '0;
      for (int segment = 0; segment < Segments; segment++) begin
        if (covers(segment, lead, head.group_log) && (owners[segment] != '0)) begin
          lead_free[lead] = 1'b0;
        end
      end
      for (int engine = 0; engine < NumSiso; engine++) begin
        if (covers(engine / SegmentEngines, lead, head.group_log) && !fence_q[engine]) begin
          lead_unfenced[lead] = lead_unfenced[lead] + 1'b1;
        end
      end
    end

    commit_ok = (!dec_ctx_commit || head_valid) && (block_commit == '0 || dec_ctx_commit) &&
        (!dec_ctx_commit || (skipped ? (block_commit == '0) :
         ((block_commit != '0) && ((block_commit & (block_commit - 1'b1)) == '0))));
    for (int lead = 0; lead < Segments; lead++) begin
      if (block_commit[lead]) begin
        commit_ok = commit_ok && lead_free[lead] && (lead_unfenced[lead] != '0);
        for (int other = 0; other < Segments; other++) begin
          if (lead_free[other] && ((lead_unfenced[other] > lead_unfenced[lead]) ||
              ((lead_unfenced[other] == lead_unfenced[lead]) && (other < lead)))) begin
            commit_ok = 1'b0;
          end
        end
      end
    end
  end

  // A committed block holds the slot and size it was committed with
  logic [Segments-1:0] committed_q;
  logic [JobSlotW-1:0] committed_slot_q;
  logic [GroupLogW-1:0] committed_log_q;
  logic held_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) committed_q <= '0;
    else committed_q <= block_commit;
  end

  always_ff @(posedge clk) begin
    committed_slot_q <= head.slot;
    committed_log_q  <= head.group_log;
  end

  always_comb begin
    held_ok = 1'b1;
    for (int j = 0; j < Segments; j++) begin
      if (committed_q[j]) begin
        held_ok = held_ok && status[j].active && (ctx_cfg[j].slot == committed_slot_q) &&
            (ctx_cfg[j].group_log == committed_log_q);
      end
    end
  end

  // Region releases against a commit-order reference. A block has ended once it posts its
  // final job or report, and a skipped block at its commit.
  logic [CbAddrW-1:0] expect_words;
  logic [JobSlots-1:0][CbAddrW-1:0] ref_words_q;
  logic [JobSlots-1:0] ref_ended_q;
  logic [JobSlots-1:0][JobSlotW-1:0] slot_entry_q;
  logic [OrderW-1:0] commits_q;
  logic [OrderW-1:0] releases_q;
  logic [JobSlotW-1:0] commit_entry;
  logic [JobSlotW-1:0] release_entry;
  logic block_ended;
  logic release_ok;

  always_comb begin
    logic [KW-1:0] rows;
    logic [KW-1:0] lanes;
    rows = (head.code == CODE_DB) ? head.m : (head.m >> 1);
    lanes = KW'(SegmentEngines) << head.group_log;
`ifdef FORMAL
    // A shift in place of the divider keeps the proof small, and the Verilator run divides
    expect_words = CbAddrW'((((rows - 1'b1) >> ($clog2(SegmentEngines) + int'(head.group_log))) +
                             1'b1) * KW'(head.p));
`else
    expect_words = CbAddrW'(((rows - 1'b1) / lanes + 1'b1) * KW'(head.p));
`endif
  end

  assign commit_entry = commits_q[JobSlotW-1:0];
  assign release_entry = releases_q[JobSlotW-1:0];
  // The report of a skipped block is posted in its commit cycle, before its entry is recorded
  assign block_ended = post_push && (post_job.kind != POST_CHECK) && !(dec_ctx_commit && skipped);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits_q   <= '0;
      releases_q  <= '0;
      ref_ended_q <= '0;
    end else begin
      if (block_ended) ref_ended_q[slot_entry_q[post_job.slot]] <= 1'b1;
      if (dec_ctx_commit) begin
        commits_q <= commits_q + 1'b1;
        ref_ended_q[commit_entry] <= skipped;
      end
      if (release_valid) releases_q <= releases_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_ctx_commit) begin
      ref_words_q[commit_entry] <= expect_words;
      slot_entry_q[head.slot]   <= commit_entry;
    end
  end

  assign release_ok = (OrderW'(commits_q - releases_q) <= OrderW'(JobSlots)) &&
      (release_valid == ((commits_q != releases_q) && ref_ended_q[release_entry])) &&
      (!release_valid || (release_words == ref_words_q[release_entry]));

  // Reports. Every block owed a report sits in exactly one place: a context, the post unit's
  // job queue or job register (as a final job or report), or the queue of written blocks.
  localparam int unsigned WrittenW = JobSlotW + IterW + 2;

  // Wide enough for every place at once (the contexts, two queues and the job register)
  logic [JobSlots-1:0][3:0] places;
  logic result_ok;
  logic places_ok;

  always_comb begin
    logic [1:0] job_rd;
    logic [2:0] job_count;
    logic [1:0] written_rd;
    logic [2:0] written_count;
    post_job_t entry;
    post_job_t current;
    logic [WrittenW-1:0] written;
    job_rd = u_ctrl.u_post.u_job_fifo.rd_ptr_q;
    job_count = u_ctrl.u_post.u_job_fifo.count_q;
    written_rd = u_ctrl.u_post.u_written_fifo.rd_ptr_q;
    written_count = u_ctrl.u_post.u_written_fifo.count_q;
    current = u_ctrl.u_post.job_q;
    for (int slot = 0; slot < JobSlots; slot++) begin
      places[slot] = '0;
      for (int j = 0; j < Segments; j++) begin
        if (status[j].active && (ctx_cfg[j].slot == JobSlotW'(slot))) begin
          places[slot] = places[slot] + 1'b1;
        end
      end
      for (int position = 0; position < PostDepth; position++) begin
        entry = u_ctrl.u_post.u_job_fifo.entries_q[2'(job_rd+2'(position))];
        if ((3'(position) < job_count) && (entry.kind != POST_CHECK) &&
            (entry.slot == JobSlotW'(slot))) begin
          places[slot] = places[slot] + 1'b1;
        end
        written = u_ctrl.u_post.u_written_fifo.entries_q[2'(written_rd+2'(position))];
        if ((3'(position) < written_count) &&
            (written[WrittenW-1-:JobSlotW] == JobSlotW'(slot))) begin
          places[slot] = places[slot] + 1'b1;
        end
      end
      // PU_IDLE is state 0 of the post unit
      if ((u_ctrl.u_post.state_q != '0) && (current.kind != POST_CHECK) &&
          (current.slot == JobSlotW'(slot))) begin
        places[slot] = places[slot] + 1'b1;
      end
    end
    places_ok = 1'b1;
    for (int slot = 0; slot < JobSlots; slot++) begin
      places_ok = places_ok && (places[slot] == 4'(owed_q[slot]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (result_valid) owed_q[result.slot] <= 1'b0;
      if (dec_ctx_commit) owed_q[head.slot] <= 1'b1;
    end
  end

  assign result_ok = !result_valid || owed_q[result.slot];

  // Helper assertions, so that induction closes. FIFO pointers agree with their counts, the
  // post unit writes out only final jobs and has room for them, a retiring block's job
  // carries its slot, and the order table matches the reference entry by entry.
  localparam int unsigned PostPtrW = $clog2(PostDepth);

  function automatic logic fifo_shape(logic [PostPtrW-1:0] rd, logic [PostPtrW-1:0] wr,
                                      logic [PostPtrW:0] count);
    return (count <= (PostPtrW + 1)'(PostDepth)) && (wr == PostPtrW'(rd + PostPtrW'(count)));
  endfunction

  logic [Segments-1:0][2:0] block_state;
  post_job_t [Segments-1:0] block_retire_job;

  for (genvar j = 0; j < Segments; j++) begin : g_block
    assign block_state[j] = u_ctrl.g_block[j].u_block.state_q;
    assign block_retire_job[j] = u_ctrl.g_block[j].u_block.retire_job_q;
  end

  logic shape_ok;
  logic post_ok;
  logic retire_ok;
  logic order_ok;

  always_comb begin
    logic [3:0] post_state;
    post_job_t current;
    shape_ok = fifo_shape(u_ctrl.u_post.u_job_fifo.rd_ptr_q, u_ctrl.u_post.u_job_fifo.wr_ptr_q,
                          u_ctrl.u_post.u_job_fifo.count_q) &&
        fifo_shape(u_ctrl.u_post.u_written_fifo.rd_ptr_q,
                   u_ctrl.u_post.u_written_fifo.wr_ptr_q, u_ctrl.u_post.u_written_fifo.count_q);

    // States 1 to 6 of the post unit are START, PREPARE, READ, VERDICT, REQUEST and OUTPUT
    post_state = u_ctrl.u_post.state_q;
    current = u_ctrl.u_post.job_q;
    post_ok = (post_state <= 4'd6) &&
        ((post_state < 4'd2) || (current.kind != POST_REPORT)) &&
        ((post_state < 4'd5) || (current.kind != POST_CHECK)) &&
        ((post_state != 4'd6) || (u_ctrl.u_post.u_written_fifo.count_q != (PostPtrW + 1)'(PostDepth)));

    // State 6 of a block is RETIRE
    retire_ok = 1'b1;
    for (int j = 0; j < Segments; j++) begin
      if (block_state[j] == 3'd6) begin
        retire_ok = retire_ok && (block_retire_job[j].slot == ctx_cfg[j].slot) &&
            (block_retire_job[j].kind != POST_CHECK);
      end
    end

    order_ok = (u_ctrl.order_head_q == releases_q) && (u_ctrl.order_tail_q == commits_q);
    for (int entry = 0; entry < JobSlots; entry++) begin
      if (OrderW'(JobSlotW'(entry - release_entry)) < OrderW'(commits_q - releases_q)) begin
        order_ok = order_ok && (u_ctrl.order_words_q[entry] == ref_words_q[entry]) &&
            (u_ctrl.order_done_q[entry] == ref_ended_q[entry]);
      end
    end
    for (int j = 0; j < Segments; j++) begin
      if (status[j].active) begin
        order_ok = order_ok && (u_ctrl.order_index_q[j] == slot_entry_q[ctx_cfg[j].slot]) &&
            (OrderW'(JobSlotW'(u_ctrl.order_index_q[j] - release_entry)) <
             OrderW'(commits_q - releases_q)) && !ref_ended_q[u_ctrl.order_index_q[j]];
        for (int other = j + 1; other < Segments; other++) begin
          order_ok = order_ok &&
              (!status[other].active || (u_ctrl.order_index_q[other] != u_ctrl.order_index_q[j]));
        end
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

`ifdef CHECK_RELEASE
  h_owners :
  assert property (@(posedge clk) !rst_n || owners_ok);
  h_shape :
  assert property (@(posedge clk) !rst_n || shape_ok);
  h_post :
  assert property (@(posedge clk) !rst_n || post_ok);
  h_retire :
  assert property (@(posedge clk) !rst_n || retire_ok);
  h_places :
  assert property (@(posedge clk) !rst_n || places_ok);
  h_order :
  assert property (@(posedge clk) !rst_n || order_ok);
`endif

`ifdef CHECK_REPORT
  h_owners :
  assert property (@(posedge clk) !rst_n || owners_ok);
  h_shape :
  assert property (@(posedge clk) !rst_n || shape_ok);
  h_post :
  assert property (@(posedge clk) !rst_n || post_ok);
  h_retire :
  assert property (@(posedge clk) !rst_n || retire_ok);
`endif

`ifdef CHECK_GROUPS
  a_owners :
  assert property (@(posedge clk) !rst_n || owners_ok);
  a_commit :
  assert property (@(posedge clk) !rst_n || commit_ok);
  a_committed :
  assert property (@(posedge clk) !rst_n || held_ok);
`endif

`ifdef CHECK_RELEASE
  a_release :
  assert property (@(posedge clk) !rst_n || release_ok);
`endif

`ifdef CHECK_REPORT
  a_places :
  assert property (@(posedge clk) !rst_n || places_ok);
  a_result :
  assert property (@(posedge clk) !rst_n || result_ok);
`endif
`else
  // Activity of the run, so that a run that never packs or reports is seen
  int unsigned commits_seen;
  int unsigned reports_seen;
  int unsigned results_seen;
  int unsigned releases_seen;
  int unsigned packed_seen;
  int unsigned running;

  always_comb begin
    running = 0;
    for (int j = 0; j < Segments; j++) running += int'(status[j].active);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      commits_seen  <= commits_seen + 32'(dec_ctx_commit && !skipped);
      reports_seen  <= reports_seen + 32'(dec_ctx_commit && skipped);
      results_seen  <= results_seen + 32'(result_valid);
      releases_seen <= releases_seen + 32'(release_valid);
      packed_seen   <= packed_seen + 32'(running >= 2);
    end else begin
      commits_seen  <= 0;
      reports_seen  <= 0;
      results_seen  <= 0;
      releases_seen <= 0;
      packed_seen   <= 0;
    end
  end

  final begin
    $display("blocks %0d, skipped %0d, results %0d, releases %0d, cycles with two or more blocks %0d",
             commits_seen, reports_seen, results_seen, releases_seen, packed_seen);
    if (commits_seen == 0 || reports_seen == 0 || results_seen == 0 || packed_seen == 0) begin
      $error("the run did not commit, skip, report and pack blocks");
    end
  end

  h_shape :
  assert property (@(posedge clk) disable iff (!rst_n) shape_ok);
  h_post :
  assert property (@(posedge clk) disable iff (!rst_n) post_ok);
  h_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire_ok);
  h_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_owners :
  assert property (@(posedge clk) disable iff (!rst_n) owners_ok);
  a_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ok);
  a_committed :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok);
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_ok);
  a_places :
  assert property (@(posedge clk) disable iff (!rst_n) places_ok);
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> owed_q[result.slot]);
`endif

endmodule
