// APB, acceptance and completion ring checks for the queue manager
module mct_regs_queues_checker
  import mct_pkg::*;
#(
    parameter  int unsigned NumQueues = 8,
    parameter  int unsigned AxiDataW  = 256,
    localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pready,
    input logic                                       pslverr,
    input logic                                       irq,
    input logic        [ NumQueues-1:0]               ctx_regs_head_valid,
    input head_class_e [ NumQueues-1:0]               ctx_regs_head_class,
    input logic                                       ctx_regs_room_decode,
    input logic                                       ctx_regs_room_encode,
    input logic        [ NumQueues-1:0]               ctx_regs_fetch_busy,
    input logic        [ NumQueues-1:0][RingIdxW-1:0] ctx_regs_sq_head,
    input logic                                       regs_ctx_accept_valid,
    input logic        [  QueueIdW-1:0]               regs_ctx_accept_queue,
    input logic                                       regs_ctx_accept_flush,
    input logic        [ NumQueues-1:0]               regs_ctx_abort,
    input logic        [ NumQueues-1:0]               regs_ctx_flush,
    input logic                                       regs_dma_cpl_req_valid,
    input logic                                       dma_regs_cpl_req_ready,
    input logic        [     AddrW-1:0]               regs_dma_cpl_req_addr,
    input logic                                       regs_dma_cpl_valid,
    input logic                                       dma_regs_cpl_ready,
    input logic        [  AxiDataW-1:0]               regs_dma_cpl_data,
    input logic        [AxiDataW/8-1:0]               regs_dma_cpl_strb,
    input logic        [ NumQueues-1:0]               enable,
    input logic        [ NumQueues-1:0]               pause,
    input logic        [ NumQueues-1:0]               flush_busy,
    input logic        [ NumQueues-1:0][RingIdxW-1:0] sq_tail,
    input logic        [ NumQueues-1:0][         3:0] cq_size,
    input logic        [ NumQueues-1:0][RingIdxW-1:0] cq_tail,
    input logic        [ NumQueues-1:0][RingIdxW-1:0] cq_head,
    input logic        [ NumQueues-1:0][RingIdxW-1:0] cq_reserve,
    input logic        [ NumQueues-1:0][RingIdxW-1:0] cq_write,
    input logic                                       take_valid,
    input logic        [  QueueIdW-1:0]               take_queue,
    input logic                                       done_valid,
    input logic        [  QueueIdW-1:0]               done_queue,
    input logic                                       done_ok,
    input logic                                       access,
    input logic                                       pwrite,
    input logic        [          31:0]               pwdata,
    input logic        [           3:0]               pstrb,
    input logic                                       queue_hit,
    input logic        [ QueueSelW-1:0]               queue_sel,
    input logic        [           5:0]               queue_offset,
    input logic        [ NumQueues-1:0][         3:0] weight,
    input logic        [ NumQueues-1:0]               cmd_write,
    input logic        [ NumQueues-1:0]               pause_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the flush bit is read
    input logic        [          16:0]               write_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ NumQueues-1:0]               slot_free,
    input logic        [ NumQueues-1:0][         3:0] sq_size,
    input logic        [ NumQueues-1:0][         7:0] coalesce_count,
    input logic        [ NumQueues-1:0]               coalesce_raise
);

  localparam int unsigned IdxW = RingIdxW + 1;

  function automatic logic [IdxW-1:0] ring_dist(logic [RingIdxW-1:0] to, logic [RingIdxW-1:0] from,
                                                logic [3:0] size_log2);
    return (IdxW'(to) - IdxW'(from)) & ((IdxW'(2) << size_log2) - 1'b1);
  endfunction

  logic [QueueSelW-1:0] accept_index;
  logic [QueueSelW-1:0] take_index;
  logic [QueueSelW-1:0] done_index;
  logic                 checks_on_q;
  logic [NumQueues-1:0] open_q;
  logic [NumQueues-1:0] flush_q;

  assign accept_index = regs_ctx_accept_queue[QueueSelW-1:0];
  assign take_index   = take_queue[QueueSelW-1:0];
  assign done_index   = done_queue[QueueSelW-1:0];

  // Checks start one cycle after reset, from a flop, to keep rst_n purely asynchronous
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
      open_q      <= '0;
      flush_q     <= '0;
    end else begin
      checks_on_q <= 1'b1;
      open_q      <= enable & ~pause;
      flush_q     <= regs_ctx_flush;
    end
  end

  // APB: exactly one wait state, responses only in the access phase
  a_apb_wait :
  assert property (@(posedge clk) disable iff (!checks_on_q) psel && penable && !pready |=> pready);
  a_apb_phase :
  assert property (@(posedge clk) disable iff (!checks_on_q) pready |-> psel && penable);
  a_apb_single :
  assert property (@(posedge clk) disable iff (!checks_on_q) pready |=> !pready);
  a_apb_error :
  assert property (@(posedge clk) disable iff (!checks_on_q) pslverr |-> pready);

  // Normal acceptance only of an open, non-empty queue with a head, pipeline room and a free
  // completion slot
  a_accept_open :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      regs_ctx_accept_valid && !regs_ctx_accept_flush |-> open_q[accept_index]);
  a_accept_head :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      regs_ctx_accept_valid && !regs_ctx_accept_flush |-> ctx_regs_head_valid[accept_index]);
  a_accept_room :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      regs_ctx_accept_valid && !regs_ctx_accept_flush |->
      (ctx_regs_head_class[accept_index] == HEAD_ERROR) ||
      ((ctx_regs_head_class[accept_index] == HEAD_DECODE) && ctx_regs_room_decode) ||
      ((ctx_regs_head_class[accept_index] == HEAD_ENCODE) && ctx_regs_room_encode));
  a_accept_nonempty :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      regs_ctx_accept_valid && !regs_ctx_accept_flush |->
      (ctx_regs_sq_head[accept_index] != sq_tail[accept_index]));
  a_accept_slot :
  assert property (@(posedge clk) disable iff (!checks_on_q) regs_ctx_accept_valid |-> ring_dist(
      cq_reserve[accept_index], cq_head[accept_index], cq_size[accept_index]
  ) < (IdxW'(1) << cq_size[accept_index]));

  // The flush flag of a grant comes from the flush state, so we check both
  // ends against the state of the cycle before. A flush acceptance needs a
  // descriptor left, no descriptor read outstanding and a flush the context
  // unit has already seen.
  a_flush_no_normal :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      regs_ctx_accept_valid && !regs_ctx_accept_flush |-> !flush_q[accept_index]);
  a_flush_accept_pre :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      regs_ctx_accept_valid && regs_ctx_accept_flush |->
      regs_ctx_flush[accept_index] && flush_q[accept_index] &&
      !ctx_regs_fetch_busy[accept_index] &&
      (ctx_regs_sq_head[accept_index] != sq_tail[accept_index]));
  a_flush_paused :
  assert property (@(posedge clk) disable iff (!checks_on_q) (flush_busy & ~pause) == '0);

  for (genvar q = 0; q < NumQueues; q++) begin : g_abort
    a_abort_pulse :
    assert property (@(posedge clk) disable iff (!checks_on_q)
        regs_ctx_abort[q] |=> !regs_ctx_abort[q]);
  end

  // Completions of a queue follow its reservations, and responses follow writes
  a_take_reserved :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      take_valid |-> cq_write[take_index] != cq_reserve[take_index]);
  a_done_written :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      done_valid |-> cq_tail[done_index] != cq_write[done_index]);

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    // Reservations never run more than a ring ahead of the consumer
    a_reserve_in_ring :
    assert property (@(posedge clk) disable iff (!checks_on_q) ring_dist(
        cq_reserve[q], cq_head[q], cq_size[q]
    ) <= (IdxW'(1) << cq_size[q]));

    a_ring_order :
    assert property (@(posedge clk) disable iff (!checks_on_q) ring_dist(
        cq_write[q], cq_tail[q], cq_size[q]
    ) <= ring_dist(
        cq_reserve[q], cq_tail[q], cq_size[q]
    ) && ring_dist(
        cq_reserve[q], cq_tail[q], cq_size[q]
    ) <= (IdxW'(1) << cq_size[q]));
  end

  // Completion write client handshakes
  a_cpl_req_stable :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      regs_dma_cpl_req_valid && !dma_regs_cpl_req_ready |=>
      regs_dma_cpl_req_valid && $stable(
      regs_dma_cpl_req_addr
  ));
  a_cpl_data_stable :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      regs_dma_cpl_valid && !dma_regs_cpl_ready |=>
      regs_dma_cpl_valid && $stable(
      regs_dma_cpl_data
  ) && $stable(
      regs_dma_cpl_strb
  ));

  // Quiet in reset; sampled on the clock, because an immediate check on the
  // reset edge races the asynchronous reset of the flops it looks at
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !irq && !regs_ctx_accept_valid &&
      regs_ctx_abort == '0 && regs_ctx_flush == '0);
  /* verilator lint_on SYNCASYNCNET */

  // Doorbell checks of the addressed queue
  localparam logic [5:0] OffSqBaseLo = 6'h0C;
  localparam logic [5:0] OffSqBaseHi = 6'h10;
  localparam logic [5:0] OffSqSize = 6'h14;
  localparam logic [5:0] OffSqTail = 6'h18;
  localparam logic [5:0] OffCqBaseLo = 6'h20;
  localparam logic [5:0] OffCqBaseHi = 6'h24;
  localparam logic [5:0] OffCqSize = 6'h28;
  localparam logic [5:0] OffCqHead = 6'h30;

  logic            queue_write;
  logic            ring_write;
  logic [IdxW-1:0] new_index;
  logic [IdxW-1:0] sq_mask;
  logic [IdxW-1:0] cq_mask;
  logic [IdxW-1:0] sq_ahead;
  logic [IdxW-1:0] cq_unread;
  logic [IdxW-1:0] cq_claimed;
  logic            selected_flushing;

  assign queue_write = access && pwrite && queue_hit;
  assign ring_write = queue_write && ((queue_offset == OffSqBaseLo) ||
      (queue_offset == OffSqBaseHi) || (queue_offset == OffSqSize) ||
      (queue_offset == OffCqBaseLo) || (queue_offset == OffCqBaseHi) ||
      (queue_offset == OffCqSize));

  always_comb begin
    logic [31:0] strobe_mask;
    logic [31:0] old_value;
    strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    old_value = '0;
    sq_mask = '0;
    cq_mask = '0;
    sq_ahead = '0;
    cq_unread = '0;
    cq_claimed = '0;
    selected_flushing = 1'b0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (queue_sel == QueueSelW'(queue_index)) begin
        old_value = (queue_offset == OffSqTail) ? 32'(sq_tail[queue_index]) :
            32'(cq_head[queue_index]);
        sq_mask = (IdxW'(2) << sq_size[queue_index]) - 1'b1;
        cq_mask = (IdxW'(2) << cq_size[queue_index]) - 1'b1;
        selected_flushing = flush_busy[queue_index];
      end
    end
    new_index = IdxW'(RingIdxW'((old_value & ~strobe_mask) | (pwdata & strobe_mask)));
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (queue_sel == QueueSelW'(queue_index)) begin
        sq_ahead =
            ring_dist(RingIdxW'(new_index), ctx_regs_sq_head[queue_index], sq_size[queue_index]);
        cq_unread = ring_dist(cq_tail[queue_index], RingIdxW'(new_index), cq_size[queue_index]);
        cq_claimed = ring_dist(cq_reserve[queue_index], RingIdxW'(new_index), cq_size[queue_index]);
      end
    end
  end

  sq_tail_beyond_ring :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      queue_write && (queue_offset == OffSqTail) && (new_index > sq_mask));
  sq_tail_past_head :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      queue_write && (queue_offset == OffSqTail) && (new_index <= sq_mask) &&
      (sq_ahead > (sq_mask >> 1) + 1'b1));
  cq_head_beyond_ring :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      queue_write && (queue_offset == OffCqHead) && (new_index > cq_mask));
  cq_head_past_tail :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      queue_write && (queue_offset == OffCqHead) && (new_index <= cq_mask) &&
      (cq_unread > (cq_mask >> 1) + 1'b1));
  cq_head_behind_reserved :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      queue_write && (queue_offset == OffCqHead) && (new_index <= cq_mask) &&
      (cq_unread <= (cq_mask >> 1) + 1'b1) && (cq_claimed > (cq_mask >> 1) + 1'b1));

  // Flush cases
  flush_ring_move :
  cover property (@(posedge clk) disable iff (!checks_on_q) ring_write && selected_flushing);

  for (genvar q = 0; q < NumQueues; q++) begin : g_flush_cover
    flush_paused :
    cover property (@(posedge clk) disable iff (!checks_on_q)
        cmd_write[q] && write_bits[0] && !flush_busy[q] && pause[q]);
    flush_slot_wait :
    cover property (@(posedge clk) disable iff (!checks_on_q)
        flush_busy[q] && (ctx_regs_sq_head[q] != sq_tail[q]) && !slot_free[q]);
    flush_second :
    cover property (@(posedge clk) disable iff (!checks_on_q)
        cmd_write[q] && write_bits[0] && flush_busy[q]);
    flush_resume :
    cover property (@(posedge clk) disable iff (!checks_on_q)
        pause_write[q] && !pwdata[1] && flush_busy[q]);
  end

  // Weighted grants beside a paused queue
  logic weights_unequal;
  logic queue_paused;

  always_comb begin
    logic       open_seen;
    logic [3:0] open_weight;
    open_seen = 1'b0;
    open_weight = '0;
    weights_unequal = 1'b0;
    queue_paused = 1'b0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (enable[queue_index] && pause[queue_index] && !flush_busy[queue_index]) begin
        queue_paused = 1'b1;
      end
      if (enable[queue_index] && !pause[queue_index]) begin
        if (open_seen && (weight[queue_index] != open_weight)) weights_unequal = 1'b1;
        open_seen   = 1'b1;
        open_weight = weight[queue_index];
      end
    end
  end

  weights_with_paused_queue :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      regs_ctx_accept_valid && !regs_ctx_accept_flush && weights_unequal && queue_paused);

  // Interrupt coalescing. A raise with no record in the cycle before comes from the timer.
  logic [NumQueues-1:0] record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else begin
      for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
        record_q[queue_index] <= done_valid && done_ok && (done_queue == QueueIdW'(queue_index)) &&
            (coalesce_count[queue_index] > 8'd1);
      end
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_irq_cover
    irq_by_count :
    cover property (@(posedge clk) disable iff (!checks_on_q) coalesce_raise[q] && record_q[q]);
    irq_by_timer :
    cover property (@(posedge clk) disable iff (!checks_on_q) coalesce_raise[q] && !$past(
        done_valid && done_ok && (done_queue == QueueIdW'(q))
    ));
    completion_ring_full :
    cover property (@(posedge clk) disable iff (!checks_on_q) enable[q] && (ring_dist(
        cq_tail[q], cq_head[q], cq_size[q]
    ) == (IdxW'(1) << cq_size[q])));
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Queue numbers need fewer bits in small builds
  logic unused_queue_bits;
  assign unused_queue_bits = ^{regs_ctx_accept_queue, take_queue, done_queue};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind mct_regs_queues mct_regs_queues_checker #(
    .NumQueues(NumQueues),
    .AxiDataW (AxiDataW)
) u_checker (.*);
