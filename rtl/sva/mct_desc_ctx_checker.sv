// Assertions of the descriptor and context unit
module mct_desc_ctx_checker
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
#(
    parameter int unsigned NumSiso   = 16,
    parameter int unsigned NumQueues = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                        regs_ctx_accept_valid,
    input logic        [ QueueIdW-1:0] regs_ctx_accept_queue,
    input logic                        regs_ctx_accept_flush,
    input logic        [NumQueues-1:0] regs_ctx_flush,
    input logic        [NumQueues-1:0] ctx_regs_head_valid,
    input head_class_e [NumQueues-1:0] ctx_regs_head_class,
    input logic        [NumQueues-1:0] ctx_regs_fetch_busy,
    input logic                        ctx_regs_room_decode,
    input logic                        ctx_regs_room_encode,
    input logic        [RingSlotW-1:0] accept_sq_index,
    input logic                        ctx_regs_cpl_valid,
    input logic                        ctx_regs_cpl_ready,
    input logic        [ QueueIdW-1:0] ctx_regs_cpl_queue,
    input cpl_t                        ctx_regs_cpl,
    input code_e                       ctx_regs_cpl_code,
    input logic                        ctx_regs_idle,

    input logic             ctx_dma_desc_req_valid,
    input logic             dma_ctx_desc_req_ready,
    input logic [AddrW-1:0] ctx_dma_desc_req_addr,

    input logic                   ctx_cb_alloc_valid,
    input logic                   cb_ctx_alloc_ready,
    input logic    [ CbAddrW-1:0] ctx_cb_alloc_words,
    input logic                   ctx_rr_job_valid,
    input logic                   rr_ctx_job_ready,
    input rr_job_t                ctx_rr_job,
    input logic                   rr_ctx_done_valid,
    input logic    [JobSlotW-1:0] rr_done_slot,
    input logic    [JobSlots-1:0] ctx_rr_abort,

    input logic                    ctx_dec_cfg_valid,
    input dec_cfg_t                ctx_dec_cfg,
    input logic                    dec_ctx_commit,
    input logic                    dec_ctx_result_valid,
    input logic     [JobSlotW-1:0] result_slot,
    input logic     [JobSlots-1:0] ctx_dec_abort,

    input logic                    ctx_enc_job_valid,
    input logic                    enc_ctx_job_ready,
    input enc_job_t                ctx_enc_job,
    input logic                    enc_ctx_done_valid,
    input logic     [EncSlotW-1:0] enc_done_slot,
    input logic     [EncSlots-1:0] ctx_enc_abort,

    input logic                                    accept_decode,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the mode fields are read
    input ctx_desc_t                               accept_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    accept_encode,
    input logic      [ JobSlotW-1:0]               jobs_accept_slot,
    input logic      [ EncSlotW-1:0]               enc_accept_slot,
    input logic                                    decode_taken,
    input logic      [ JobSlotW-1:0]               decode_read_slot,
    input logic                                    encode_taken,
    input logic      [ EncSlotW-1:0]               encode_read_slot,
    input logic      [ JobSlots-1:0]               jobs_busy,
    input logic      [ EncSlots-1:0]               enc_busy,
    input logic      [NumQueues-1:0][RingIdxW-1:0] flush_count,

    input logic                       setup_done_valid,
    input logic      [LaneCountW-1:0] setup_p,
    input logic      [        KW-1:0] setup_m,
    input logic      [  WindowsW-1:0] setup_windows,
    input logic      [           4:0] setup_last_window_r4,
    input logic      [   CbAddrW-1:0] setup_cb_words,
    input logic      [ GroupLogW-1:0] setup_group_log,
    input logic      [        KW-1:0] setup_k,
    input code_e                      setup_code,
    input arp_seed_t                  setup_arp,
    input logic      [           1:0] shadow_count
);

  // Outstanding completions a queue can owe, flushed descriptors included
  localparam int unsigned ModelW = RingIdxW;
  localparam int unsigned ModelDepth = 1 << ModelW;

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // Acceptance rules of the queue manager
  head_class_e                 accept_class;
  logic                        accept_held;
  logic                        accept_fetch_busy;
  logic                        accept_flushing;
  logic                        accept_flushing_before;
  logic                        accept_behind_flushed;
  logic                        accept_normal;
  logic                        accept_flush;
  logic        [NumQueues-1:0] flush_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_before_q <= '0;
    end else begin
      flush_before_q <= regs_ctx_flush;
    end
  end

  assign accept_normal = regs_ctx_accept_valid && !regs_ctx_accept_flush;
  assign accept_flush  = regs_ctx_accept_valid && regs_ctx_accept_flush;

  always_comb begin
    accept_class = HEAD_ERROR;
    accept_held = 1'b0;
    accept_fetch_busy = 1'b0;
    accept_flushing = 1'b0;
    accept_flushing_before = 1'b0;
    accept_behind_flushed = 1'b0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (regs_ctx_accept_queue == QueueIdW'(queue_index)) begin
        accept_class = ctx_regs_head_class[queue_index];
        accept_held = ctx_regs_head_valid[queue_index];
        accept_fetch_busy = ctx_regs_fetch_busy[queue_index];
        accept_flushing = regs_ctx_flush[queue_index];
        accept_flushing_before = flush_before_q[queue_index];
        accept_behind_flushed = (flush_count[queue_index] != '0);
      end
    end
  end

  accept_of_held_head :
  assert property (@(posedge clk) disable iff (!checks_on)
      accept_normal |-> accept_held && (int'(regs_ctx_accept_queue) < NumQueues));

  accept_with_room :
  assert property (@(posedge clk) disable iff (!checks_on)
      accept_normal |-> (accept_class != HEAD_DECODE || ctx_regs_room_decode) &&
      (accept_class != HEAD_ENCODE || ctx_regs_room_encode));

  flush_accept_after_fetch :
  assert property (@(posedge clk) disable iff (!checks_on)
      accept_flush |-> (int'(regs_ctx_accept_queue) < NumQueues) && !accept_fetch_busy &&
      accept_flushing && accept_flushing_before);

  accept_not_behind_flushed :
  assert property (@(posedge clk) disable iff (!checks_on)
      accept_normal |-> !accept_behind_flushed);

  room_stable_until_accept :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_regs_room_decode && !accept_normal |=> ctx_regs_room_decode);

  encode_room_stable_until_accept :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_regs_room_encode && !accept_normal |=> ctx_regs_room_encode);

  for (genvar queue_index = 0; queue_index < NumQueues; queue_index++) begin : g_head
    head_stable_until_accept :
    assert property (@(posedge clk) disable iff (!checks_on)
        ctx_regs_head_valid[queue_index] &&
        !(regs_ctx_accept_valid && regs_ctx_accept_queue == QueueIdW'(queue_index)) |=>
        ctx_regs_head_valid[queue_index] && $stable(
        ctx_regs_head_class[queue_index]
    ));
  end

  // Handshakes hold their payload
  cpl_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_regs_cpl_valid && !ctx_regs_cpl_ready |=>
      ctx_regs_cpl_valid && $stable(
      ctx_regs_cpl
  ) && $stable(
      ctx_regs_cpl_queue
  ) && $stable(
      ctx_regs_cpl_code
  ));

  desc_request_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_dma_desc_req_valid && !dma_ctx_desc_req_ready |=>
      ctx_dma_desc_req_valid && $stable(
      ctx_dma_desc_req_addr
  ));

  alloc_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_cb_alloc_valid && !cb_ctx_alloc_ready |=>
      ctx_cb_alloc_valid && $stable(
      ctx_cb_alloc_words
  ));

  rr_job_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_rr_job_valid && !rr_ctx_job_ready |=> ctx_rr_job_valid && $stable(
      ctx_rr_job
  ));

  enc_job_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_enc_job_valid && !enc_ctx_job_ready |=> ctx_enc_job_valid && $stable(
      ctx_enc_job
  ));

  cfg_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_dec_cfg_valid && !dec_ctx_commit |=> ctx_dec_cfg_valid && $stable(
      ctx_dec_cfg
  ));

  // Shadow slots
  commit_of_offered_slot :
  assert property (@(posedge clk) disable iff (!checks_on) dec_ctx_commit |-> ctx_dec_cfg_valid);

  shadow_within_two :
  assert property (@(posedge clk) disable iff (!checks_on) shadow_count <= 2'd2);

  // Setup values in range
  localparam int unsigned Segments = pack_segments(NumSiso);
  localparam int unsigned GroupLogMax = $clog2(Segments);
  localparam int unsigned RegionCap = region_cap_words(NumSiso);
  localparam int unsigned BoundaryWords = bnd_words(NumSiso);
  localparam int unsigned DecisionWords = hd_words(NumSiso);

  logic        [CbAddrW+1:0] setup_region_words;
  int unsigned               setup_rows;
  int unsigned               setup_group;
  int unsigned               setup_chunk;
  int unsigned               setup_decisions;
  int unsigned               setup_boundary_words;
  int unsigned               setup_decision_words;
  assign setup_rows = (setup_code == CODE_DB) ? int'(setup_m) : int'(setup_m) / 2;
  assign setup_group = (NumSiso / Segments) << setup_group_log;
  assign setup_region_words = (CbAddrW + 2)'(((setup_rows - 1) / setup_group + 1) * int'(setup_p));
  assign setup_chunk = 32 * setup_group / NumSiso;
  assign setup_decisions = (setup_code == CODE_DB) ? 2 * int'(setup_m) : int'(setup_m);
  assign setup_boundary_words =
      (int'(setup_p) * int'(setup_windows) + setup_group - 1) / setup_group;
  assign setup_decision_words = (setup_decisions + setup_chunk - 1) / setup_chunk * int'(setup_p);

  setup_p_in_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> setup_p >= 1 && int'(setup_p) <= NumSiso);

  setup_p_times_m :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> int'(setup_p) * int'(setup_m) == int'(setup_k));

  setup_windows_in_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> setup_windows >= 1 && setup_last_window_r4 >= 5'd16);

  setup_group_covers_lanes :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> int'(setup_group_log) <= GroupLogMax && setup_group >= int'(setup_p));

  // A packed block must fit its share of the pool and every store at its group size
  setup_packed_group_fits :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid && setup_group < NumSiso |-> int'(setup_region_words) <= RegionCap &&
      setup_boundary_words <= BoundaryWords && setup_decision_words <= DecisionWords);

  setup_region_fits_pool :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> int'(setup_region_words) <= ext_bank_words(
      NumSiso
  ) && setup_region_words == (CbAddrW + 2)'(setup_cb_words));

  // Duo-binary geometry: 4 divides M, windows of 16 couples, ARP increments below P·M
  logic setup_arp_in_range;

  always_comb begin
    setup_arp_in_range = 1'b1;
    for (int unsigned c = 0; c < 4; c++) begin
      if (int'(setup_arp.increment_q[c]) >= int'(setup_p) ||
          KW'(setup_arp.increment_r[c]) >= setup_m) begin
        setup_arp_in_range = 1'b0;
      end
    end
    for (int unsigned lane = 0; lane < NumSiso; lane++) begin
      if (lane >= int'(setup_p) && setup_arp.lane_q0[lane] != '0) setup_arp_in_range = 1'b0;
      if (lane < int'(setup_p) && int'(setup_arp.lane_q0[lane]) >= int'(setup_p)) begin
        setup_arp_in_range = 1'b0;
      end
    end
  end

  setup_db_lanes :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid && (setup_code == CODE_DB) |-> setup_m[1:0] == '0 &&
      setup_m >= KW'(DbWindowSteps) && int'(setup_windows) == int'(setup_m) / DbWindowSteps &&
      int'(setup_last_window_r4) == int'(setup_m) - DbWindowSteps * (int'(setup_windows) - 1));

  setup_db_arp_in_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid && (setup_code == CODE_DB) |-> setup_arp_in_range);

  // Jobs that reach rate recovery keep one order through rate recovery and the decoder
  localparam int unsigned SentPtrW = JobSlotW + 1;

  logic [JobSlotW-1:0] sent_slot_q[2*JobSlots];
  logic [SentPtrW-1:0] sent_ptr_q;
  logic [SentPtrW-1:0] rr_done_ptr_q;
  logic [SentPtrW-1:0] commit_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_ptr_q    <= '0;
      rr_done_ptr_q <= '0;
      commit_ptr_q  <= '0;
    end else begin
      if (ctx_rr_job_valid && rr_ctx_job_ready) begin
        sent_slot_q[sent_ptr_q] <= ctx_rr_job.slot;
        sent_ptr_q <= sent_ptr_q + 1'b1;
      end
      if (rr_ctx_done_valid) rr_done_ptr_q <= rr_done_ptr_q + 1'b1;
      if (dec_ctx_commit) commit_ptr_q <= commit_ptr_q + 1'b1;
    end
  end

  rr_done_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      rr_ctx_done_valid |-> rr_done_ptr_q != sent_ptr_q &&
      rr_done_slot == sent_slot_q[rr_done_ptr_q]);

  commit_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_commit |-> commit_ptr_q != rr_done_ptr_q &&
      ctx_dec_cfg.slot == sent_slot_q[commit_ptr_q]);

  // Packed blocks end in any order, so each committed slot reports exactly once
  logic [JobSlots-1:0] decoding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoding_q <= '0;
    end else begin
      if (dec_ctx_result_valid) decoding_q[result_slot] <= 1'b0;
      if (dec_ctx_commit) decoding_q[ctx_dec_cfg.slot] <= 1'b1;
    end
  end

  commit_not_decoding :
  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_commit |-> !decoding_q[ctx_dec_cfg.slot]);

  result_of_commit :
  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_result_valid |-> decoding_q[result_slot] ||
      (dec_ctx_commit && ctx_dec_cfg.slot == result_slot));

  // Encode jobs come back in the order the encoder took them
  logic [EncSlotW-1:0] enc_slot_q      [2*EncSlots];
  logic [  EncSlotW:0] enc_taken_ptr_q;
  logic [  EncSlotW:0] enc_done_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_taken_ptr_q <= '0;
      enc_done_ptr_q  <= '0;
    end else begin
      if (ctx_enc_job_valid && enc_ctx_job_ready) begin
        enc_slot_q[enc_taken_ptr_q] <= ctx_enc_job.slot;
        enc_taken_ptr_q <= enc_taken_ptr_q + 1'b1;
      end
      if (enc_ctx_done_valid) enc_done_ptr_q <= enc_done_ptr_q + 1'b1;
    end
  end

  enc_done_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      enc_ctx_done_valid |-> enc_done_ptr_q != enc_taken_ptr_q &&
      enc_done_slot == enc_slot_q[enc_done_ptr_q]);

  // Abort bits only on slots that hold a job
  abort_on_busy_job_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
      ((ctx_rr_abort | ctx_dec_abort) & ~jobs_busy) == '0);

  abort_on_busy_enc_slot :
  assert property (@(posedge clk) disable iff (!checks_on) (ctx_enc_abort & ~enc_busy) == '0);

  // Every slot owes exactly one completion per job
  logic [JobSlots-1:0] decode_owed_q;
  logic [EncSlots-1:0] encode_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_owed_q <= '0;
      encode_owed_q <= '0;
    end else begin
      if (decode_taken) decode_owed_q[decode_read_slot] <= 1'b0;
      if (encode_taken) encode_owed_q[encode_read_slot] <= 1'b0;
      if (accept_decode) decode_owed_q[jobs_accept_slot] <= 1'b1;
      if (accept_encode) encode_owed_q[enc_accept_slot] <= 1'b1;
    end
  end

  decode_completion_once :
  assert property (@(posedge clk) disable iff (!checks_on)
      decode_taken |-> decode_owed_q[decode_read_slot]);

  encode_completion_once :
  assert property (@(posedge clk) disable iff (!checks_on)
      encode_taken |-> encode_owed_q[encode_read_slot]);

  decode_slot_reused_after_completion :
  assert property (@(posedge clk) disable iff (!checks_on)
      accept_decode |-> !decode_owed_q[jobs_accept_slot]);

  encode_slot_reused_after_completion :
  assert property (@(posedge clk) disable iff (!checks_on)
      accept_encode |-> !encode_owed_q[enc_accept_slot]);

  // One completion per acceptance, in acceptance order within a queue
  typedef struct packed {
    logic                 flushed;
    logic [RingSlotW-1:0] sq_index;
    code_e                code;
  } expected_t;

  expected_t                 order_q      [NumQueues] [ModelDepth];
  logic      [   ModelW-1:0] order_head_q [NumQueues];
  logic      [   ModelW-1:0] order_tail_q [NumQueues];
  logic                      cpl_take;
  logic                      cpl_expected;
  expected_t                 cpl_model;
  logic      [NumQueues-1:0] queue_idle;

  assign cpl_take = ctx_regs_cpl_valid && ctx_regs_cpl_ready;

  always_comb begin
    cpl_expected = 1'b0;
    cpl_model = '0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      queue_idle[queue_index] = (order_head_q[queue_index] == order_tail_q[queue_index]);
      if (ctx_regs_cpl_queue == QueueIdW'(queue_index)) begin
        cpl_expected = !queue_idle[queue_index];
        cpl_model = order_q[queue_index][order_head_q[queue_index]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
        order_head_q[queue_index] <= '0;
        order_tail_q[queue_index] <= '0;
      end
    end else begin
      for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
        if (regs_ctx_accept_valid && regs_ctx_accept_queue == QueueIdW'(queue_index)) begin
          order_q[queue_index][order_tail_q[queue_index]] <= '{
              flushed: regs_ctx_accept_flush,
              sq_index: accept_sq_index,
              code: (accept_decode || accept_encode) ? accept_desc.code : CODE_LTE
          };
          order_tail_q[queue_index] <= order_tail_q[queue_index] + 1'b1;
        end
        if (cpl_take && ctx_regs_cpl_queue == QueueIdW'(queue_index)) begin
          order_head_q[queue_index] <= order_head_q[queue_index] + 1'b1;
        end
      end
    end
  end

  completion_of_accepted_job :
  assert property (@(posedge clk) disable iff (!checks_on) cpl_take |-> cpl_expected);

  completion_in_queue_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      cpl_take |-> ctx_regs_cpl.sq_index == 16'(cpl_model.sq_index) &&
      (ctx_regs_cpl.status == CPL_FLUSHED) == cpl_model.flushed);

  // The code beside a record is its job's, and LTE for a head that never ran
  completion_code_of_job :
  assert property (@(posedge clk) disable iff (!checks_on)
      cpl_take |-> ctx_regs_cpl_code == cpl_model.code);

  // Record fields that a status rules out
  aborted_record_fields :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_regs_cpl_valid && ctx_regs_cpl.status == CPL_ABORTED |->
      ctx_regs_cpl.iterations == '0 && !ctx_regs_cpl.crc_pass && !ctx_regs_cpl.crc_checked &&
      !ctx_regs_cpl.early_stop);

  flushed_record_fields :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_regs_cpl_valid && ctx_regs_cpl.status == CPL_FLUSHED |->
      ctx_regs_cpl.tag == '0 && ctx_regs_cpl.k == '0 && ctx_regs_cpl.reason == '0 &&
      ctx_regs_cpl.iterations == '0 && !ctx_regs_cpl.harq_partial && !ctx_regs_cpl.encode);

  idle_means_no_job :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_regs_idle |-> (&queue_idle) && !ctx_regs_cpl_valid);

  // Accepted decode jobs by algorithm, stop rule and HARQ mode
  maxlog_no_stop_no_harq :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_NONE) &&
      (accept_desc.harq == HARQ_NONE));
  maxlog_no_stop_harq_store :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_NONE) &&
      (accept_desc.harq == HARQ_STORE));
  maxlog_no_stop_harq_combine :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_NONE) &&
      (accept_desc.harq == HARQ_COMBINE));
  maxlog_crc_stop_no_harq :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_CRC) &&
      (accept_desc.harq == HARQ_NONE));
  maxlog_crc_stop_harq_store :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_CRC) &&
      (accept_desc.harq == HARQ_STORE));
  maxlog_crc_stop_harq_combine :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_CRC) &&
      (accept_desc.harq == HARQ_COMBINE));
  maxlog_stable_stop_no_harq :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_STABLE) &&
      (accept_desc.harq == HARQ_NONE));
  maxlog_stable_stop_harq_store :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_STABLE) &&
      (accept_desc.harq == HARQ_STORE));
  maxlog_stable_stop_harq_combine :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_STABLE) &&
      (accept_desc.harq == HARQ_COMBINE));
  maxlog_either_stop_no_harq :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_EITHER) &&
      (accept_desc.harq == HARQ_NONE));
  maxlog_either_stop_harq_store :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_EITHER) &&
      (accept_desc.harq == HARQ_STORE));
  maxlog_either_stop_harq_combine :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_MAXLOG) && (accept_desc.stop == STOP_EITHER) &&
      (accept_desc.harq == HARQ_COMBINE));
  logmap_no_stop_no_harq :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_NONE) &&
      (accept_desc.harq == HARQ_NONE));
  logmap_no_stop_harq_store :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_NONE) &&
      (accept_desc.harq == HARQ_STORE));
  logmap_no_stop_harq_combine :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_NONE) &&
      (accept_desc.harq == HARQ_COMBINE));
  logmap_crc_stop_no_harq :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_CRC) &&
      (accept_desc.harq == HARQ_NONE));
  logmap_crc_stop_harq_store :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_CRC) &&
      (accept_desc.harq == HARQ_STORE));
  logmap_crc_stop_harq_combine :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_CRC) &&
      (accept_desc.harq == HARQ_COMBINE));
  logmap_stable_stop_no_harq :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_STABLE) &&
      (accept_desc.harq == HARQ_NONE));
  logmap_stable_stop_harq_store :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_STABLE) &&
      (accept_desc.harq == HARQ_STORE));
  logmap_stable_stop_harq_combine :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_STABLE) &&
      (accept_desc.harq == HARQ_COMBINE));
  logmap_either_stop_no_harq :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_EITHER) &&
      (accept_desc.harq == HARQ_NONE));
  logmap_either_stop_harq_store :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_EITHER) &&
      (accept_desc.harq == HARQ_STORE));
  logmap_either_stop_harq_combine :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.algo == ALGO_LOGMAP) && (accept_desc.stop == STOP_EITHER) &&
      (accept_desc.harq == HARQ_COMBINE));

  // Redundancy versions, E against Ncb, and filler
  logic          rr_take;
  logic          enc_take;
  logic [NcbW:0] enc_kw;
  logic [NcbW:0] enc_ncb;

  assign rr_take  = ctx_rr_job_valid && rr_ctx_job_ready;
  assign enc_take = ctx_enc_job_valid && enc_ctx_job_ready;
  assign enc_kw   = (NcbW + 1)'(((int'(ctx_enc_job.k) + 4 + 31) / 32) * 96);
  assign enc_ncb  = (ctx_enc_job.ncb == '0) ? enc_kw : (NcbW + 1)'(ctx_enc_job.ncb);

  decode_rv0_below_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      rr_take && (ctx_rr_job.rv == 2'd0) && (EW'(ctx_rr_job.ncb) > ctx_rr_job.e));
  decode_rv0_past_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      rr_take && (ctx_rr_job.rv == 2'd0) && (EW'(ctx_rr_job.ncb) < ctx_rr_job.e));
  decode_rv1_below_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      rr_take && (ctx_rr_job.rv == 2'd1) && (EW'(ctx_rr_job.ncb) > ctx_rr_job.e));
  decode_rv1_past_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      rr_take && (ctx_rr_job.rv == 2'd1) && (EW'(ctx_rr_job.ncb) < ctx_rr_job.e));
  decode_rv2_below_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      rr_take && (ctx_rr_job.rv == 2'd2) && (EW'(ctx_rr_job.ncb) > ctx_rr_job.e));
  decode_rv2_past_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      rr_take && (ctx_rr_job.rv == 2'd2) && (EW'(ctx_rr_job.ncb) < ctx_rr_job.e));
  decode_rv3_below_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      rr_take && (ctx_rr_job.rv == 2'd3) && (EW'(ctx_rr_job.ncb) > ctx_rr_job.e));
  decode_rv3_past_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      rr_take && (ctx_rr_job.rv == 2'd3) && (EW'(ctx_rr_job.ncb) < ctx_rr_job.e));
  encode_rv0_below_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      enc_take && (ctx_enc_job.rv == 2'd0) && (EW'(enc_ncb) > ctx_enc_job.e));
  encode_rv0_past_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      enc_take && (ctx_enc_job.rv == 2'd0) && (EW'(enc_ncb) < ctx_enc_job.e));
  encode_rv1_below_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      enc_take && (ctx_enc_job.rv == 2'd1) && (EW'(enc_ncb) > ctx_enc_job.e));
  encode_rv1_past_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      enc_take && (ctx_enc_job.rv == 2'd1) && (EW'(enc_ncb) < ctx_enc_job.e));
  encode_rv2_below_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      enc_take && (ctx_enc_job.rv == 2'd2) && (EW'(enc_ncb) > ctx_enc_job.e));
  encode_rv2_past_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      enc_take && (ctx_enc_job.rv == 2'd2) && (EW'(enc_ncb) < ctx_enc_job.e));
  encode_rv3_below_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      enc_take && (ctx_enc_job.rv == 2'd3) && (EW'(enc_ncb) > ctx_enc_job.e));
  encode_rv3_past_ncb :
  cover property (@(posedge clk) disable iff (!checks_on)
      enc_take && (ctx_enc_job.rv == 2'd3) && (EW'(enc_ncb) < ctx_enc_job.e));
  duo_binary_decode :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_decode && (accept_desc.code == CODE_DB));
  duo_binary_encode :
  cover property (@(posedge clk) disable iff (!checks_on)
      accept_encode && (accept_desc.code == CODE_DB));
  duo_binary_all_lanes :
  cover property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid && (setup_code == CODE_DB) && (int'(setup_p) == NumSiso));
  decode_filler :
  cover property (@(posedge clk) disable iff (!checks_on) rr_take && (ctx_rr_job.filler != '0));
  encode_filler :
  cover property (@(posedge clk) disable iff (!checks_on) enc_take && (ctx_enc_job.filler != '0));

endmodule

bind mct_desc_ctx mct_desc_ctx_checker #(
    .NumSiso  (NumSiso),
    .NumQueues(NumQueues)
) u_desc_ctx_checker (
    .rr_done_slot        (rr_ctx_done.slot),
    .result_slot         (dec_ctx_result.slot),
    .enc_done_slot       (enc_ctx_done.slot),
    .jobs_busy           (u_jobs.busy_q),
    .enc_busy            (u_enc.busy_q),
    .flush_count         (u_retire.flush_count_q),
    .setup_p             (setup_result.p),
    .setup_m             (setup_result.m),
    .setup_windows       (setup_result.windows),
    .setup_last_window_r4(setup_result.last_window_r4),
    .setup_cb_words      (setup_result.cb_words),
    .setup_group_log     (setup_result.group_log),
    .setup_arp           (setup_result.arp),
    .shadow_count        (u_jobs.shadow_count_q),
    .*
);
