// Queue commands, pause and flush. An abort or flush write pulses the abort
// line of its queue. A flush also pauses the queue and keeps it flushing
// until every descriptor between SQ_HEAD and SQ_TAIL has been taken by a flush
// acceptance and every completion slot of the queue has been written back.
// A resume written while the queue flushes is held and applied at the end.
module mct_regs_flush
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8
) (
    input logic clk,
    input logic rst_n,

    // Accepted APB writes, one bit per queue
    input logic [NumQueues-1:0] cmd_write,
    input logic                 cmd_flush,
    input logic                 cmd_abort,
    input logic [NumQueues-1:0] pause_write,
    input logic                 pause_value,
    input logic [NumQueues-1:0] error_pause,

    // SQ_TAIL access in this cycle, accepted or not
    input logic [NumQueues-1:0] tail_access,

    input logic [NumQueues-1:0][RingIdxW-1:0] sq_tail,
    input logic [NumQueues-1:0][RingIdxW-1:0] ctx_regs_sq_head,
    input logic [NumQueues-1:0]               ctx_regs_fetch_busy,
    input logic [NumQueues-1:0]               slot_free,
    input logic [NumQueues-1:0]               slots_written,

    output logic [NumQueues-1:0] pause,
    output logic [NumQueues-1:0] resume_pending,
    output logic [NumQueues-1:0] flush_busy,
    output logic [NumQueues-1:0] flush_ready,
    output logic [NumQueues-1:0] regs_ctx_abort
);

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic pause_q;
    logic resume_pending_q;
    logic flush_busy_q;
    logic flush_seen_q;
    logic flush_ready_q;
    logic tail_access_q;
    logic abort_q;

    logic start;
    logic finish;
    logic resume;
    logic descriptors_left;

    assign start = cmd_write[q] && cmd_flush && !flush_busy_q;
    assign descriptors_left = (ctx_regs_sq_head[q] != sq_tail[q]);

    // A doorbell in flight may extend the flush, so the end waits for it
    assign finish = flush_busy_q && !descriptors_left && slots_written[q] && !tail_access[q];
    assign resume = pause_write[q] ? !pause_value : resume_pending_q;

    // Pause, pending resume and flush state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pause_q          <= 1'b0;
        resume_pending_q <= 1'b0;
        flush_busy_q     <= 1'b0;
      end else begin
        if (start) begin
          pause_q          <= 1'b1;
          resume_pending_q <= 1'b0;
          flush_busy_q     <= 1'b1;
        end else if (finish) begin
          pause_q          <= !resume;
          resume_pending_q <= 1'b0;
          flush_busy_q     <= 1'b0;
        end else if (flush_busy_q) begin
          if (pause_write[q]) begin
            resume_pending_q <= !pause_value;
          end
        end else if (pause_write[q]) begin
          pause_q <= pause_value;
        end

        // A failed completion write pauses the queue and drops a pending resume
        if (error_pause[q]) begin
          pause_q          <= 1'b1;
          resume_pending_q <= 1'b0;
        end
      end
    end

    // Flush acceptance precondition, registered like the normal eligibility.
    // The context unit must have seen the flush for a cycle and have no
    // descriptor read of the queue outstanding.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_seen_q  <= 1'b0;
        flush_ready_q <= 1'b0;
        tail_access_q <= 1'b0;
        abort_q       <= 1'b0;
      end else begin
        flush_seen_q <= flush_busy_q;
        flush_ready_q <= flush_busy_q && flush_seen_q && !ctx_regs_fetch_busy[q] && slot_free[q] &&
            descriptors_left;
        tail_access_q <= tail_access[q];
        abort_q <= cmd_write[q] && (cmd_flush || cmd_abort) && !flush_busy_q;
      end
    end

    // A tail write can move SQ_TAIL back onto SQ_HEAD, so no flush acceptance
    // is issued until the registered precondition has seen the new tail
    assign flush_ready[q] = flush_ready_q && flush_busy_q && !tail_access[q] && !tail_access_q;

    assign pause[q] = pause_q;
    assign resume_pending[q] = resume_pending_q;
    assign flush_busy[q] = flush_busy_q;
    assign regs_ctx_abort[q] = abort_q;
  end

endmodule
