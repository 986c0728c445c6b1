// Assertions of the descriptor and context unit
module mct_desc_ctx_checker
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
#(
    parameter int unsigned NumSiso     = 16,
    parameter int unsigned NumQueues   = 8,
    parameter int unsigned RetireDepth = 16,
    parameter int unsigned ErrorSlots  = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                        regs_ctx_accept_valid,
    input logic        [ QueueIdW-1:0] regs_ctx_accept_queue,
    input logic        [NumQueues-1:0] ctx_regs_head_valid,
    input head_class_e [NumQueues-1:0] ctx_regs_head_class,
    input logic                        ctx_regs_room_decode,
    input logic                        ctx_regs_room_encode,
    input logic        [RingSlotW-1:0] accept_sq_index,
    input logic                        ctx_regs_cpl_valid,
    input logic                        ctx_regs_cpl_ready,
    input logic        [ QueueIdW-1:0] ctx_regs_cpl_queue,
    input cpl_t                        ctx_regs_cpl,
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

    input logic                    ctx_dec_cfg_valid,
    input dec_cfg_t                ctx_dec_cfg,
    input logic                    dec_ctx_commit,
    input logic                    dec_ctx_result_valid,
    input logic     [JobSlotW-1:0] result_slot,

    input logic                  setup_done_valid,
    input logic [LaneCountW-1:0] setup_p,
    input logic [        KW-1:0] setup_m,
    input logic [  WindowsW-1:0] setup_windows,
    input logic [           4:0] setup_last_window_r4,
    input logic [   CbAddrW-1:0] setup_cb_words,
    input logic [        KW-1:0] setup_k,
    input logic [           1:0] shadow_count,
    input logic [           3:0] error_count_q
);

  localparam int unsigned CountW = 16;

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // Acceptance rules of the queue manager
  head_class_e accept_class;
  logic        accept_held;

  always_comb begin
    accept_class = HEAD_ERROR;
    accept_held  = 1'b0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (regs_ctx_accept_queue == QueueIdW'(queue_index)) begin
        accept_class = ctx_regs_head_class[queue_index];
        accept_held  = ctx_regs_head_valid[queue_index];
      end
    end
  end

  accept_of_held_head :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_ctx_accept_valid |-> accept_held && (int'(regs_ctx_accept_queue) < NumQueues));

  accept_with_room :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_ctx_accept_valid |-> (accept_class != HEAD_DECODE || ctx_regs_room_decode) &&
      (accept_class != HEAD_ENCODE || ctx_regs_room_encode));

  room_stable_until_accept :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_regs_room_decode && !regs_ctx_accept_valid |=> ctx_regs_room_decode);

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

  cfg_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_dec_cfg_valid && !dec_ctx_commit |=> ctx_dec_cfg_valid && $stable(
      ctx_dec_cfg
  ));

  // Shadow slots and the retire queue
  commit_of_offered_slot :
  assert property (@(posedge clk) disable iff (!checks_on) dec_ctx_commit |-> ctx_dec_cfg_valid);

  shadow_within_two :
  assert property (@(posedge clk) disable iff (!checks_on) shadow_count <= 2'd2);

  error_heads_within_slots :
  assert property (@(posedge clk) disable iff (!checks_on) int'(error_count_q) <= ErrorSlots);

  // Setup values in range
  logic [CbAddrW+1:0] setup_region_words;
  assign setup_region_words = (CbAddrW + 2)'((((int'(setup_m) / 2) - 1) / NumSiso + 1) *
                                             int'(setup_p));

  setup_p_in_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> setup_p >= 1 && int'(setup_p) <= NumSiso);

  setup_p_times_m :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> int'(setup_p) * int'(setup_m) == int'(setup_k));

  setup_windows_in_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> setup_windows >= 1 && setup_last_window_r4 >= 5'd16);

  setup_region_fits_pool :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_done_valid |-> int'(setup_region_words) <= ext_bank_words(
      NumSiso
  ) && setup_region_words == (CbAddrW + 2)'(setup_cb_words));

  // Decode jobs keep their slot order on every interface
  logic [JobSlotW-1:0] rr_job_slot_q;
  logic [JobSlotW-1:0] rr_done_slot_q;
  logic [JobSlotW-1:0] commit_slot_q;
  logic [JobSlotW-1:0] result_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_job_slot_q  <= '0;
      rr_done_slot_q <= '0;
      commit_slot_q  <= '0;
      result_slot_q  <= '0;
    end else begin
      if (ctx_rr_job_valid && rr_ctx_job_ready) rr_job_slot_q <= rr_job_slot_q + 1'b1;
      if (rr_ctx_done_valid) rr_done_slot_q <= rr_done_slot_q + 1'b1;
      if (dec_ctx_commit) commit_slot_q <= commit_slot_q + 1'b1;
      if (dec_ctx_result_valid) result_slot_q <= result_slot_q + 1'b1;
    end
  end

  rr_job_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_rr_job_valid |-> ctx_rr_job.slot == rr_job_slot_q);

  rr_done_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      rr_ctx_done_valid |-> rr_done_slot == rr_done_slot_q);

  commit_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_commit |-> ctx_dec_cfg.slot == commit_slot_q);

  result_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_result_valid |-> result_slot == result_slot_q);

  // One completion per accepted job, in acceptance order within a queue
  logic [RingSlotW-1:0] order_q[NumQueues][RetireDepth];
  logic [CountW-1:0] order_head_q[NumQueues];
  logic [CountW-1:0] order_tail_q[NumQueues];
  logic [CountW-1:0] in_flight_q;
  logic cpl_take;
  logic cpl_expected;
  logic cpl_index_matches;

  assign cpl_take = ctx_regs_cpl_valid && ctx_regs_cpl_ready;

  always_comb begin
    cpl_expected = 1'b0;
    cpl_index_matches = 1'b0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (ctx_regs_cpl_queue == QueueIdW'(queue_index)) begin
        cpl_expected = (order_head_q[queue_index] != order_tail_q[queue_index]);
        cpl_index_matches = (16'(order_q[queue_index][
            int'(order_head_q[queue_index]) % RetireDepth]) == ctx_regs_cpl.sq_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
        order_head_q[queue_index] <= '0;
        order_tail_q[queue_index] <= '0;
      end
      in_flight_q <= '0;
    end else begin
      for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
        if (regs_ctx_accept_valid && regs_ctx_accept_queue == QueueIdW'(queue_index)) begin
          order_q[queue_index][int'(order_tail_q[queue_index])%RetireDepth] <= accept_sq_index;
          order_tail_q[queue_index] <= order_tail_q[queue_index] + 1'b1;
        end
        if (cpl_take && ctx_regs_cpl_queue == QueueIdW'(queue_index)) begin
          order_head_q[queue_index] <= order_head_q[queue_index] + 1'b1;
        end
      end
      in_flight_q <= in_flight_q + CountW'(regs_ctx_accept_valid) - CountW'(cpl_take);
    end
  end

  completion_of_accepted_job :
  assert property (@(posedge clk) disable iff (!checks_on) cpl_take |-> cpl_expected);

  completion_in_queue_order :
  assert property (@(posedge clk) disable iff (!checks_on) cpl_take |-> cpl_index_matches);

  // The retire queue plus the completion register
  jobs_within_retire_queue :
  assert property (@(posedge clk) disable iff (!checks_on) int'(in_flight_q) <= RetireDepth + 1);

  idle_means_no_job :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctx_regs_idle |-> in_flight_q == '0 && !ctx_regs_cpl_valid);

endmodule

bind mct_desc_ctx mct_desc_ctx_checker #(
    .NumSiso    (NumSiso),
    .NumQueues  (NumQueues),
    .RetireDepth(RetireDepth),
    .ErrorSlots (ErrorSlots)
) u_desc_ctx_checker (
    .rr_done_slot        (rr_ctx_done.slot),
    .result_slot         (dec_ctx_result.slot),
    .setup_p             (setup_result.p),
    .setup_m             (setup_result.m),
    .setup_windows       (setup_result.windows),
    .setup_last_window_r4(setup_result.last_window_r4),
    .setup_cb_words      (setup_result.cb_words),
    .shadow_count        (u_jobs.shadow_count_q),
    .*
);
