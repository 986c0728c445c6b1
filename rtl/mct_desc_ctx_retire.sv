// Completion order of every queue.
// Each queue keeps a small FIFO that names what its next completions belong
// to (a job table slot, an encoder slot or a refused head), plus a count of
// FLUSHED records that follow them. A round-robin pick among the queues whose
// oldest completion is ready loads the completion register, so one queue
// never waits for a job of another.
module mct_desc_ctx_retire
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
#(
    parameter int unsigned NumQueues = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                              accept_valid,
    input  logic                              accept_flush,
    input  logic         [ QueueIdW-1:0]      accept_queue,
    input  order_entry_t                      accept_entry,
    input  ctx_error_t                        accept_error,
    input  logic         [RingSlotW-1:0]      accept_sq_index,
    input  logic         [NumQueues-1:0][3:0] regs_ctx_sq_size_log2,
    output logic         [NumQueues-1:0]      error_room,
    output logic                              retire_empty,

    input  logic  [JobSlots-1:0] decode_ready,
    output logic  [JobSlotW-1:0] decode_read_slot,
    input  cpl_t                 decode_read_cpl,
    input  code_e                decode_read_code,
    output logic                 decode_taken,
    input  logic  [EncSlots-1:0] encode_ready,
    output logic  [EncSlotW-1:0] encode_read_slot,
    input  cpl_t                 encode_read_cpl,
    input  code_e                encode_read_code,
    output logic                 encode_taken,

    output logic                 ctx_regs_cpl_valid,
    input  logic                 ctx_regs_cpl_ready,
    output logic  [QueueIdW-1:0] ctx_regs_cpl_queue,
    output cpl_t                 ctx_regs_cpl,
    output code_e                ctx_regs_cpl_code
);

  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned ErrorCountW = $clog2(ErrorPerQueue + 1);

  // Per-queue order and refused heads
  order_entry_t [NumQueues-1:0]                  order_head;
  logic         [NumQueues-1:0]                  order_empty;
  logic         [NumQueues-1:0]                  order_push;
  logic         [NumQueues-1:0]                  order_pop;
  ctx_error_t   [NumQueues-1:0]                  error_head;
  logic         [NumQueues-1:0]                  error_push;
  logic         [NumQueues-1:0]                  error_pop;
  logic         [NumQueues-1:0][ErrorCountW-1:0] error_count;
  logic         [NumQueues-1:0]                  flush_pop;

  for (genvar queue_index = 0; queue_index < NumQueues; queue_index++) begin : g_queue
    // Room is given by the acceptance rules, so only the checker looks at these
    /* verilator lint_off UNUSEDSIGNAL */
    logic [OrderCountW-1:0] order_count;
    logic                   order_full;
    logic                   error_empty;
    logic                   error_full;
    /* verilator lint_on UNUSEDSIGNAL */

    assign order_push[queue_index] = accept_valid && !accept_flush &&
        (accept_queue == QueueIdW'(queue_index));
    assign error_push[queue_index] = order_push[queue_index] && (accept_entry.kind == ENTRY_ERROR);
    assign error_pop[queue_index] = order_pop[queue_index] &&
        (order_head[queue_index].kind == ENTRY_ERROR);
    assign error_room[queue_index] = (error_count[queue_index] < ErrorCountW'(ErrorPerQueue));

    mct_fifo #(
        .Depth(OrderDepth),
        .Width($bits(order_entry_t))
    ) u_order (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (order_push[queue_index]),
        .push_data(accept_entry),
        .pop      (order_pop[queue_index]),
        .head_data(order_head[queue_index]),
        .empty    (order_empty[queue_index]),
        .full     (order_full),
        .count    (order_count)
    );

    mct_fifo #(
        .Depth(ErrorPerQueue),
        .Width($bits(ctx_error_t))
    ) u_error (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (error_push[queue_index]),
        .push_data(accept_error),
        .pop      (error_pop[queue_index]),
        .head_data(error_head[queue_index]),
        .empty    (error_empty),
        .full     (error_full),
        .count    (error_count[queue_index])
    );
  end

  // FLUSHED records follow the queue's earlier completions and carry only
  // their ring slot, so a count and the next slot stand for all of them.
  logic [NumQueues-1:0][ RingIdxW-1:0] flush_count_q;
  logic [NumQueues-1:0][RingSlotW-1:0] flush_index_q;
  logic [NumQueues-1:0]                flush_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count_q <= '0;
      flush_index_q <= '0;
    end else begin
      for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
        logic flush_push;
        logic [RingIdxW-1:0] slot_mask;
        flush_push = accept_valid && accept_flush && (accept_queue == QueueIdW'(queue_index));
        slot_mask  = (RingIdxW'(1) << regs_ctx_sq_size_log2[queue_index]) - RingIdxW'(1);
        if (flush_push != flush_pop[queue_index]) begin
          flush_count_q[queue_index] <= flush_push ? flush_count_q[queue_index] + 1'b1 :
              flush_count_q[queue_index] - 1'b1;
        end
        if (flush_pop[queue_index]) begin
          flush_index_q[queue_index] <= RingSlotW'(
              (RingIdxW'(flush_index_q[queue_index]) + 1'b1) & slot_mask);
        end else if (flush_push && flush_count_q[queue_index] == '0) begin
          flush_index_q[queue_index] <= accept_sq_index;
        end
      end
    end
  end

  for (genvar queue_index = 0; queue_index < NumQueues; queue_index++) begin : g_flush
    assign flush_pending[queue_index] = (flush_count_q[queue_index] != '0);
  end

  // Queues whose oldest completion can be written
  logic [NumQueues-1:0] candidate;

  always_comb begin
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      order_entry_t entry;
      entry = order_head[queue_index];
      if (order_empty[queue_index]) begin
        candidate[queue_index] = flush_pending[queue_index];
      end else begin
        case (entry.kind)
          ENTRY_DECODE: candidate[queue_index] = decode_ready[entry.index];
          ENTRY_ENCODE: candidate[queue_index] = encode_ready[EncSlotW'(entry.index)];
          default:      candidate[queue_index] = 1'b1;
        endcase
      end
    end
  end

  // Round-robin pick
  logic [QueueIdW-1:0] priority_q;
  logic                pick_valid;
  logic [QueueIdW-1:0] pick_queue;
  logic                cpl_load;

  always_comb begin
    int unsigned queue_index;
    pick_valid = 1'b0;
    pick_queue = '0;
    for (int unsigned offset = NumQueues; offset > 0; offset--) begin
      queue_index = int'(priority_q) + offset - 1;
      if (queue_index >= NumQueues) queue_index = queue_index - NumQueues;
      if (candidate[queue_index]) begin
        pick_valid = 1'b1;
        pick_queue = QueueIdW'(queue_index);
      end
    end
  end

  assign cpl_load = pick_valid && (!ctx_regs_cpl_valid || ctx_regs_cpl_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= '0;
    end else if (cpl_load) begin
      priority_q <= (int'(pick_queue) == NumQueues - 1) ? '0 : pick_queue + 1'b1;
    end
  end

  // Picked entry
  order_entry_t                 pick_entry;
  logic                         pick_flushed;
  ctx_error_t                   pick_error;
  logic         [RingSlotW-1:0] pick_flush_index;

  always_comb begin
    pick_entry = '0;
    pick_flushed = 1'b0;
    pick_error = '0;
    pick_flush_index = '0;
    for (int queue_index = 0; queue_index < NumQueues; queue_index++) begin
      if (pick_queue == QueueIdW'(queue_index)) begin
        pick_entry = order_head[queue_index];
        pick_flushed = order_empty[queue_index];
        pick_error = error_head[queue_index];
        pick_flush_index = flush_index_q[queue_index];
      end
    end
  end

  for (genvar queue_index = 0; queue_index < NumQueues; queue_index++) begin : g_pop
    assign order_pop[queue_index] = cpl_load && (pick_queue == QueueIdW'(queue_index)) &&
        !order_empty[queue_index];
    assign flush_pop[queue_index] = cpl_load && (pick_queue == QueueIdW'(queue_index)) &&
        order_empty[queue_index];
  end

  assign decode_read_slot = pick_entry.index;
  assign encode_read_slot = EncSlotW'(pick_entry.index);
  assign decode_taken = cpl_load && !pick_flushed && (pick_entry.kind == ENTRY_DECODE);
  assign encode_taken = cpl_load && !pick_flushed && (pick_entry.kind == ENTRY_ENCODE);

  // Completion register. The code travels beside the record, whose memory
  // image has no field for it, and stays LTE for records without a job.
  cpl_t  pick_cpl;
  code_e pick_code;

  always_comb begin
    pick_cpl  = '0;
    pick_code = CODE_LTE;
    if (pick_flushed) begin
      pick_cpl.status   = CPL_FLUSHED;
      pick_cpl.sq_index = 16'(pick_flush_index);
    end else begin
      case (pick_entry.kind)
        ENTRY_DECODE: begin
          pick_cpl  = decode_read_cpl;
          pick_code = decode_read_code;
        end
        ENTRY_ENCODE: begin
          pick_cpl  = encode_read_cpl;
          pick_code = encode_read_code;
        end
        default: begin
          pick_cpl.status = pick_error.fetch_error ? CPL_FETCH_ERR : CPL_INVALID;
          pick_cpl.reason = pick_error.reason;
          pick_cpl.tag = pick_error.tag;
          pick_cpl.sq_index = 16'(pick_error.sq_index);
          pick_cpl.k = pick_error.k;
          pick_cpl.encode = pick_error.encode;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_regs_cpl_valid <= 1'b0;
    end else if (cpl_load) begin
      ctx_regs_cpl_valid <= 1'b1;
    end else if (ctx_regs_cpl_ready) begin
      ctx_regs_cpl_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_load) begin
      ctx_regs_cpl_queue <= pick_queue;
      ctx_regs_cpl <= pick_cpl;
      ctx_regs_cpl_code <= pick_code;
    end
  end

  assign retire_empty = (&order_empty) && !(|flush_pending) && !ctx_regs_cpl_valid;

endmodule
