// Protocol and bank checks of rate recovery
module mct_rate_recovery_checker
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso = 16,
    parameter int unsigned AxiDataW = 256,
    parameter int unsigned BufAddrW = 8,
    localparam int unsigned RowCouples = SubblockCols / 2,
    localparam int unsigned SisoW = (NumSiso > 1) ? $clog2(NumSiso) : 1
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        ctx_rr_job_valid,
    input logic                                                        rr_ctx_job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot and error fields are checked, the structs come whole through the bind
    input rr_job_t                                                     ctx_rr_job,
    input logic       [  JobSlots-1:0]                                 ctx_rr_abort,
    input logic                                                        rr_ctx_done_valid,
    input rr_result_t                                                  rr_ctx_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                        rr_dma_llr_ready,
    input logic                                                        rr_dma_hin_ready,
    input logic                                                        front_aborted,
    input logic                                                        next_aborted,
    input logic                                                        front_load,
    input logic                                                        llr_beat_front,
    input logic                                                        llr_head_front,
    input logic       [           1:0][          EW-4:0]               llr_owed,
    input logic       [        EW-4:0]                                 llr_outstanding,
    input logic                                                        aborted,
    input logic                                                        hout_started,
    input logic                                                        hout_finished,
    input logic                                                        hout_back_q,
    input logic                                                        back_valid_q,
    input logic                                                        back_aborted_q,
    input logic                                                        back_hout_started_q,
    input logic                                                        back_hout_finished_q,
    input logic       [  JobSlotW-1:0]                                 back_slot,
    input logic                                                        rr_dma_llr_req_valid,
    input logic                                                        dma_rr_llr_req_ready,
    input logic       [     AddrW-1:0]                                 rr_dma_llr_req_addr,
    input logic       [ DmaBeatsW-1:0]                                 rr_dma_llr_req_beats,
    input logic                                                        rr_dma_hin_req_valid,
    input logic                                                        dma_rr_hin_req_ready,
    input logic       [     AddrW-1:0]                                 rr_dma_hin_req_addr,
    input logic       [ DmaBeatsW-1:0]                                 rr_dma_hin_req_beats,
    input logic                                                        rr_dma_hout_req_valid,
    input logic                                                        dma_rr_hout_req_ready,
    input logic       [     AddrW-1:0]                                 rr_dma_hout_req_addr,
    input logic       [ DmaBeatsW-1:0]                                 rr_dma_hout_req_beats,
    input logic                                                        rr_dma_hout_valid,
    input logic                                                        dma_rr_hout_ready,
    input logic       [  AxiDataW-1:0]                                 rr_dma_hout_data,
    input logic       [AxiDataW/8-1:0]                                 rr_dma_hout_strb,
    input logic                                                        rr_dma_hout_last,
    input logic                                                        dma_rr_hout_rsp_valid,
    input logic       [           2:0][             1:0][ NumSiso-1:0] rr_cb_wr_en,
    input logic       [           5:0][     NumSiso-1:0][   CbAddrW:0] cb_wr_addr,
    input logic       [           5:0][     NumSiso-1:0][     ChW-1:0] cb_wr_data,
    input logic       [     SisoW-1:0]                                 deint_group_mask,
    input logic                                                        rr_cb_tail_wr_en,
    input logic       [           2:0][SubblockCols-1:0]               buf_wr_en,
    input logic       [           2:0][SubblockCols-1:0][BufAddrW-1:0] buf_wr_addr,
    input logic       [           2:0][SubblockCols-1:0]               buf_rd_en,
    input logic       [           2:0][SubblockCols-1:0][BufAddrW-1:0] buf_rd_addr,
    input logic       [           2:0][SubblockCols-1:0]               walk_rd_en,
    input logic                                                        deint_reading,
    input logic                                                        hin_start,
    input logic                                                        hout_stream_start,
    input logic                                                        hout_issuing,
    input logic                                                        walk_lanes_valid,
    input logic       [           1:0]                                 walk_mode,
    input logic       [AxiDataW/8-1:0]                                 walk_group,
    input logic       [AxiDataW/8-1:0]                                 walk_consume,
    input logic       [           2:0][SubblockCols-1:0]               walk_bank_wr,
    input logic       [           2:0][SubblockCols-1:0]               walk_bank_rd,
    input logic                                                        deint_db,
    input logic       [     RowsW-1:0]                                 deint_rows,
    input logic                                                        deint_read_fire,
    input logic       [     RowsW-1:0]                                 deint_read_row,
    input logic       [RowCouples-1:0]                                 deint_y_mask,
    input logic       [        KW-1:0]                                 deint_y_pos,
    input logic       [           4:0]                                 deint_y_offset
);

  localparam int unsigned ByteShift = $clog2(AxiDataW / 8);
  localparam int unsigned CountW = 16;
  localparam int unsigned Entries = 3;

  logic checks_on_q;
  logic job_accept;
  logic hout_req_fire;
  logic [1:0] open_q;
  logic [1:0] open_after_done;
  logic [Entries-1:0][JobSlotW-1:0] open_slot_q;
  logic [Entries-1:0] open_tail_q;
  logic [1:0] tails_q;
  logic [Entries-1:0] killed_q;
  logic [Entries-1:0] killed_now;
  logic [CountW-1:0] hout_pending_q;
  logic [CountW-1:0] hout_pending_next;
  logic hout_older_q;
  logic [CountW-1:0] older_owed_q;

  assign job_accept = ctx_rr_job_valid && rr_ctx_job_ready;
  assign open_after_done = open_q - 2'(rr_ctx_done_valid);
  assign hout_req_fire = rr_dma_hout_req_valid && dma_rr_hout_req_ready;
  assign hout_pending_next = hout_pending_q + CountW'(hout_req_fire) -
      CountW'(dma_rr_hout_rsp_valid);

  // Open jobs, oldest in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
      open_q <= '0;
      open_slot_q <= '0;
      open_tail_q <= '0;
      tails_q <= '0;
      hout_pending_q <= '0;
    end else begin
      checks_on_q <= 1'b1;
      open_q <= open_after_done + 2'(job_accept);
      if (rr_ctx_done_valid) begin
        for (int entry = 0; entry < Entries - 1; entry++) begin
          open_slot_q[entry] <= open_slot_q[entry+1];
          open_tail_q[entry] <= open_tail_q[entry+1];
        end
      end
      if (job_accept) begin
        open_slot_q[open_after_done] <= ctx_rr_job.slot;
        open_tail_q[open_after_done] <= (ctx_rr_job.code == CODE_LTE);
      end
      if (rr_ctx_done_valid) begin
        tails_q <= 2'(rr_cb_tail_wr_en);
      end else if (rr_cb_tail_wr_en) begin
        tails_q <= tails_q + 2'd1;
      end
      hout_pending_q <= hout_pending_next;
    end
  end

  // Open jobs whose abort level has been seen
  for (genvar entry = 0; entry < Entries; entry++) begin : g_killed
    assign killed_now[entry] = killed_q[entry] ||
        ((open_q > 2'(entry)) && ctx_rr_abort[open_slot_q[entry]]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed_q <= '0;
    end else if (rr_ctx_done_valid) begin
      killed_q <= {1'b0, killed_now[Entries-1:1]};
    end else begin
      killed_q <= killed_now;
    end
  end

  // HARQ-out responses still owed to streams that began before the latest HARQ-in stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hout_older_q <= 1'b0;
      older_owed_q <= '0;
    end else if (hin_start) begin
      hout_older_q <= 1'b1;
      older_owed_q <= hout_pending_next;
    end else begin
      if (hout_stream_start) begin
        hout_older_q <= 1'b0;
      end
      older_owed_q <= older_owed_q + CountW'(hout_req_fire && hout_older_q) -
          CountW'(dma_rr_hout_rsp_valid && (older_owed_q != '0));
    end
  end

  // Jobs and reports
  a_done_for_open_job :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_done_valid |-> (open_q != '0) && (rr_ctx_done.slot == open_slot_q[0]));

  a_three_jobs_at_most :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_job_ready |-> (open_q < 2'(Entries)) || rr_ctx_done_valid);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_done_valid |=> !rr_ctx_done_valid);

  // Duo-binary jobs have no tails
  a_one_tail_per_job :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_done_valid |-> ((rr_ctx_done.dma_error || rr_ctx_done.aborted) ?
      tails_q <= 2'(open_tail_q[0]) : tails_q == 2'(open_tail_q[0])));

  a_writes_in_job :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      ((rr_cb_wr_en != '0) || rr_cb_tail_wr_en || (buf_wr_en != '0)) |-> open_q != '0);

  // Aborts. The deinterleave of the oldest job stops in the cycle its level is seen,
  // and the read data of an aborted front job is taken and dropped.
  a_no_cb_write_after_abort :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      ((rr_cb_wr_en != '0) || rr_cb_tail_wr_en) |-> !killed_q[0]);

  a_aborted_only_when_asked :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_ctx_done_valid && rr_ctx_done.aborted |-> killed_q[0]);

  a_aborted_reads_drain :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      (front_aborted |-> rr_dma_hin_ready) and
      (front_aborted && llr_beat_front |-> rr_dma_llr_ready) and
      (next_aborted && !llr_beat_front |-> rr_dma_llr_ready));

  // The beats owed to the front and the next job are all the generator has outstanding
  a_llr_owed_split :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      llr_owed[0] + llr_owed[1] == llr_outstanding);

  // A job comes to the front with no LLR beat of the job before it left
  a_front_load_clean :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      front_load |-> !llr_beat_front && !llr_head_front);

  // HARQ-in never overtakes a HARQ-out write of an earlier job
  a_harq_order :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_hin_req_valid |-> (older_owed_q == '0) && !(hout_older_q && hout_issuing));

  // The next combine pass stays off the buffer until the deinterleave has read it
  a_buffer_handover :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      deint_reading |-> (buf_wr_en == '0) && (walk_rd_en == '0));

  a_hout_response_expected :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      dma_rr_hout_rsp_valid |-> hout_pending_q != '0);

  // Request handshakes
  a_llr_req_hold :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_llr_req_valid && !dma_rr_llr_req_ready |=> rr_dma_llr_req_valid &&
      $stable(
      rr_dma_llr_req_addr
  ) && $stable(
      rr_dma_llr_req_beats
  ));

  a_hin_req_hold :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_hin_req_valid && !dma_rr_hin_req_ready |=> rr_dma_hin_req_valid &&
      $stable(
      rr_dma_hin_req_addr
  ) && $stable(
      rr_dma_hin_req_beats
  ));

  a_hout_req_hold :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_hout_req_valid && !dma_rr_hout_req_ready |=> rr_dma_hout_req_valid &&
      $stable(
      rr_dma_hout_req_addr
  ) && $stable(
      rr_dma_hout_req_beats
  ));

  a_hout_data_hold :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      rr_dma_hout_valid && !dma_rr_hout_ready |=> rr_dma_hout_valid &&
      $stable(
      rr_dma_hout_data
  ) && $stable(
      rr_dma_hout_strb
  ) && $stable(
      rr_dma_hout_last
  ));

  a_req_shape :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      (rr_dma_llr_req_valid |-> rr_dma_llr_req_beats != '0 &&
          rr_dma_llr_req_addr[ByteShift-1:0] == '0) and
      (rr_dma_hin_req_valid |-> rr_dma_hin_req_beats != '0 &&
          rr_dma_hin_req_addr[ByteShift-1:0] == '0) and
      (rr_dma_hout_req_valid |-> rr_dma_hout_req_beats != '0 &&
          rr_dma_hout_req_addr[ByteShift-1:0] == '0));

  // Kept Y couples. Validation counts them for setup, and the stream store splits
  // the Y and W sections by that count alone, so we check it against the Y pairs
  // the deinterleave has consumed when it reads the last row. Couples of that row
  // past N are not part of the block.
  localparam int unsigned RowCouplesW = $clog2(RowCouples);

  logic [  JobSlots-1:0][DbNW-1:0] y_kept_q;
  logic [  JobSlots-1:0][  KW-1:0] couples_q;
  logic [        KW-1:0]           row_first;
  logic [RowCouples-1:0]           row_in_block;
  logic [        KW-1:0]           y_last_row;
  logic [        KW-1:0]           y_consumed;

  always_ff @(posedge clk) begin
    if (job_accept) begin
      y_kept_q[ctx_rr_job.slot]  <= ctx_rr_job.y_kept;
      couples_q[ctx_rr_job.slot] <= ctx_rr_job.k;
    end
  end

  assign row_first = KW'(deint_read_row) << RowCouplesW;

  always_comb begin
    for (int couple = 0; couple < RowCouples; couple++) begin
      row_in_block[couple] = (row_first + KW'(couple)) < couples_q[back_slot];
    end
  end

  assign y_last_row = KW'($countones(deint_y_mask & row_in_block));
  assign y_consumed = deint_y_pos - KW'(deint_y_offset) + (y_last_row << 1);

  a_y_kept_consumed :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      deint_read_fire && deint_db && (deint_read_row + 1'b1 == deint_rows) |->
      y_consumed == KW'(y_kept_q[back_slot]) << 1);

  // Every lane of a group found its own bank; later passes touch only the lanes they add to
  logic [AxiDataW/8-1:0] walk_lanes;

  assign walk_lanes = (walk_mode == 2'd1) ? walk_consume : walk_group;

  a_walk_banks :
  assert property (@(posedge clk) disable iff (!checks_on_q) walk_lanes_valid |-> $countones(
      walk_lanes
  ) == $countones(
      walk_bank_wr | walk_bank_rd
  ));

  // A read and a write never meet on one buffer word
  for (genvar array = 0; array < 3; array++) begin : g_array
    for (genvar bank = 0; bank < SubblockCols; bank++) begin : g_bank
      a_no_read_during_write :
      assert property (@(posedge clk) disable iff (!checks_on_q)
          buf_wr_en[array][bank] && buf_rd_en[array][bank] |->
          buf_wr_addr[array][bank] != buf_rd_addr[array][bank]);
    end
  end

  // Chunks are whole step pairs and every stream writes the same steps
  a_cb_halves :
  assert property (@(posedge clk) disable iff (!checks_on_q) $countones(
      rr_cb_wr_en[0][0]
  ) == $countones(
      rr_cb_wr_en[0][1]
  ));

  a_cb_streams :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      (rr_cb_wr_en[1] == rr_cb_wr_en[0]) && (rr_cb_wr_en[2] == rr_cb_wr_en[0]));

  // Each group of the region takes the same chunk as group 0. The ports are indexed
  // by stream and half together.
  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_group_copy
    for (genvar port = 0; port < 6; port++) begin : g_port
      logic [SisoW-1:0] first;

      assign first = SisoW'(bank) & deint_group_mask;

      a_cb_group_copy :
      assert property (@(posedge clk) disable iff (!checks_on_q)
          (rr_cb_wr_en[port/2][port%2][bank] == rr_cb_wr_en[port/2][port%2][first]) &&
          (!rr_cb_wr_en[port/2][port%2][bank] ||
          ((cb_wr_addr[port][bank] == cb_wr_addr[port][first]) &&
          (cb_wr_data[port][bank] == cb_wr_data[port][first]))));
    end
  end

  // Aborts before and during HARQ-out. The write unit serves the back job while hout_back_q
  // is set, and hout_started counts only writes of the front job.
  logic front_abort_start;
  logic back_abort_start;

  assign front_abort_start = aborted && !front_aborted;
  assign back_abort_start  = back_valid_q && !back_aborted_q && ctx_rr_abort[back_slot];

  abort_decode_rr_before_harq_out :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      front_abort_start && !(hout_started && !hout_back_q));

  abort_decode_rr_harq_out :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      (front_abort_start && hout_started && !hout_back_q && !hout_finished) ||
      (back_abort_start && hout_back_q && back_hout_started_q && !back_hout_finished_q));

endmodule

bind mct_rate_recovery mct_rate_recovery_checker #(
    .NumSiso (NumSiso),
    .AxiDataW(AxiDataW),
    .BufAddrW(BufAddrW)
) u_rate_recovery_checker (
    .*,
    .front_aborted   (u_job_seq.aborted_q),
    .next_aborted    (u_job_seq.next_aborted_q),
    .llr_beat_front  (u_fetch.llr_beat_front),
    .llr_head_front  (u_fetch.llr_head_front),
    .llr_owed        (u_fetch.owed_q),
    .llr_outstanding (u_fetch.llr_outstanding),
    .back_slot       (back_cfg_q.slot),
    .walk_lanes_valid(u_walk.u_banks.s5_valid_q),
    .walk_mode       (u_walk.u_banks.s5_tag_q.mode),
    .walk_group      (u_walk.u_banks.s5_group_q),
    .walk_consume    (u_walk.u_banks.s5_consume_q),
    .walk_bank_wr    (u_walk.u_banks.bank_wr),
    .walk_bank_rd    (u_walk.u_banks.bank_rd),
    .cb_wr_addr      (rr_cb_wr_addr),
    .cb_wr_data      (rr_cb_wr_data),
    .deint_group_mask(back_cfg_q.group_mask),
    .deint_db        (back_cfg_q.db),
    .deint_rows      (back_cfg_q.rows),
    .deint_read_fire (u_deint.read_fire),
    .deint_read_row  (u_deint.read_row_q),
    .deint_y_mask    (u_deint.u_db_rows.mask[0]),
    .deint_y_pos     (u_deint.u_db_rows.pos_q[0]),
    .deint_y_offset  (back_cfg_q.db_offset[0])
);
