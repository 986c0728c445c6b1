// APB, acceptance and completion ring checks for the queue manager
module mct_regs_queues_checker
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8,
    parameter int unsigned AxiDataW  = 256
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
    input logic        [  QueueIdW-1:0]               done_queue
);

  localparam int unsigned IdxW = RingIdxW + 1;

  function automatic logic [IdxW-1:0] ring_dist(logic [RingIdxW-1:0] to, logic [RingIdxW-1:0] from,
                                                logic [3:0] size_log2);
    return (IdxW'(to) - IdxW'(from)) & ((IdxW'(2) << size_log2) - 1'b1);
  endfunction

  localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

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

  // Normal acceptance only of an open queue with a head, pipeline room and a free completion slot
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
