// Per-queue ring registers. We hold the software fields of every queue, the
// completion ring indices and the doorbell and ring move checks, and answer
// the accesses to the queue page. Pause and flush state come from the flush
// unit and are only read here.
module mct_regs_ring
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8
) (
    input logic clk,
    input logic rst_n,

    // Queue page access and the write once accepted
    input  logic                 access,
    input  logic                 pwrite,
    input  logic [         31:0] pwdata,
    input  logic [          3:0] pstrb,
    input  logic [NumQueues-1:0] queue_onehot,
    input  logic [ QueueIdW-1:0] queue_sel,
    input  logic [          5:0] queue_offset,
    input  logic                 write,
    output logic                 error,
    output logic [         31:0] read_data,

    // Decoded writes for the flush unit and the arbiter
    output logic [NumQueues-1:0] cmd_write,
    output logic [NumQueues-1:0] pause_write,
    output logic [NumQueues-1:0] tail_access,
    output logic [NumQueues-1:0] flush_access,
    input  logic [NumQueues-1:0] pause,
    input  logic [NumQueues-1:0] resume_pending,
    input  logic [NumQueues-1:0] flush_busy,

    input logic [NumQueues-1:0][RingIdxW-1:0] ctx_regs_sq_head,
    input logic [NumQueues-1:0]               ctx_regs_head_valid,
    input logic [NumQueues-1:0]               ctx_regs_fetch_busy,

    // Acceptances, taken records and written records
    input logic                accept_valid,
    input logic [QueueIdW-1:0] accept_queue,
    input logic                take_valid,
    input logic [QueueIdW-1:0] take_queue,
    input logic                done_valid,
    input logic [QueueIdW-1:0] done_queue,
    input logic                done_ok,
    input logic                done_bad_status,

    output logic [NumQueues-1:0]               enable,
    output logic [NumQueues-1:0][         3:0] weight,
    output logic [NumQueues-1:0][   AddrW-1:0] sq_base,
    output logic [NumQueues-1:0][         3:0] sq_size,
    output logic [NumQueues-1:0][RingIdxW-1:0] sq_tail,
    output logic [NumQueues-1:0]               sq_clear,
    output logic [NumQueues-1:0][   AddrW-1:0] cq_base,
    output logic [NumQueues-1:0][         3:0] cq_size,
    output logic [NumQueues-1:0][RingIdxW-1:0] cq_tail,
    output logic [NumQueues-1:0][RingIdxW-1:0] cq_head,
    output logic [NumQueues-1:0][RingIdxW-1:0] cq_reserve,
    output logic [NumQueues-1:0][RingIdxW-1:0] cq_write,
    output logic [NumQueues-1:0][         7:0] coalesce_count,
    output logic [NumQueues-1:0][        15:0] coalesce_timer,
    output logic [NumQueues-1:0]               slot_free,
    output logic [NumQueues-1:0]               slots_written
);

  // Queue register offsets
  localparam logic [5:0] OffQCtrl = 6'h00;
  localparam logic [5:0] OffQCmd = 6'h04;
  localparam logic [5:0] OffQStatus = 6'h08;
  localparam logic [5:0] OffSqBaseLo = 6'h0C;
  localparam logic [5:0] OffSqBaseHi = 6'h10;
  localparam logic [5:0] OffSqSize = 6'h14;
  localparam logic [5:0] OffSqTail = 6'h18;
  localparam logic [5:0] OffSqHead = 6'h1C;
  localparam logic [5:0] OffCqBaseLo = 6'h20;
  localparam logic [5:0] OffCqBaseHi = 6'h24;
  localparam logic [5:0] OffCqSize = 6'h28;
  localparam logic [5:0] OffCqTail = 6'h2C;
  localparam logic [5:0] OffCqHead = 6'h30;
  localparam logic [5:0] OffIrqCoalesce = 6'h34;
  localparam logic [5:0] OffStatDone = 6'h38;
  localparam logic [5:0] OffStatError = 6'h3C;


  localparam logic [3:0] RingLog2Max = 4'd12;
  localparam int unsigned IdxW = RingIdxW + 1;
  localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  typedef logic [IdxW-1:0] wide_idx_t;

  // Ring index helpers; indices carry a wrap bit above log2(size) bits
  function automatic wide_idx_t ring_mask(logic [3:0] size_log2);
    return (wide_idx_t'(2) << size_log2) - 1'b1;
  endfunction

  function automatic wide_idx_t ring_size(logic [3:0] size_log2);
    return wide_idx_t'(1) << size_log2;
  endfunction

  function automatic wide_idx_t ring_dist(logic [RingIdxW-1:0] to, logic [RingIdxW-1:0] from,
                                          logic [3:0] size_log2);
    return (wide_idx_t'(to) - wide_idx_t'(from)) & ring_mask(size_log2);
  endfunction

  function automatic logic [RingIdxW-1:0] ring_next(logic [RingIdxW-1:0] index,
                                                    logic [3:0] size_log2);
    return RingIdxW'((wide_idx_t'(index) + 1'b1) & ring_mask(size_log2));
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] mask;
    mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    return (old & ~mask) | (data & mask);
  endfunction

  logic [NumQueues-1:0]               enable_q;
  logic [NumQueues-1:0][         3:0] weight_q;
  logic [NumQueues-1:0][   AddrW-1:6] sq_base_q;
  logic [NumQueues-1:0][         3:0] sq_size_q;
  logic [NumQueues-1:0][RingIdxW-1:0] sq_tail_q;
  logic [NumQueues-1:0][   AddrW-1:4] cq_base_q;
  logic [NumQueues-1:0][         3:0] cq_size_q;
  logic [NumQueues-1:0][RingIdxW-1:0] cq_tail_q;
  logic [NumQueues-1:0][RingIdxW-1:0] cq_head_q;
  logic [NumQueues-1:0][RingIdxW-1:0] cq_reserve_q;
  logic [NumQueues-1:0][RingIdxW-1:0] cq_write_q;
  logic [NumQueues-1:0][         7:0] coalesce_count_q;
  logic [NumQueues-1:0][        15:0] coalesce_timer_q;
  logic [NumQueues-1:0][        31:0] stat_done_q;
  logic [NumQueues-1:0][        31:0] stat_error_q;

  logic [NumQueues-1:0]               drained;
  logic [NumQueues-1:0][         7:0] in_flight;
  logic [NumQueues-1:0]               sq_tail_bad;
  logic [NumQueues-1:0]               cq_head_bad;
  logic [QueueSelW-1:0]               sel;

  assign sel = queue_sel[QueueSelW-1:0];

  // Per-queue status and write checks
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_check
    logic                     accept_here;
    logic      [RingIdxW-1:0] sq_head_next;
    logic      [RingIdxW-1:0] sq_head_after;
    logic      [RingIdxW-1:0] new_sq_tail;
    logic      [RingIdxW-1:0] new_cq_head;
    wide_idx_t                jobs;
    wide_idx_t                sq_mask;
    wide_idx_t                sq_slots;
    wide_idx_t                cq_mask;
    wide_idx_t                cq_slots;
    wide_idx_t                sq_posted;
    wide_idx_t                sq_ahead;
    wide_idx_t                cq_unread;
    wide_idx_t                cq_step;
    wide_idx_t                cq_used;

    assign sq_mask = ring_mask(sq_size_q[q]);
    assign sq_slots = ring_size(sq_size_q[q]);
    assign cq_mask = ring_mask(cq_size_q[q]);
    assign cq_slots = ring_size(cq_size_q[q]);

    assign jobs = ring_dist(cq_reserve_q[q], cq_tail_q[q], cq_size_q[q]);
    assign in_flight[q] = (jobs > wide_idx_t'(8'hFF)) ? 8'hFF : jobs[7:0];

    assign slots_written[q] = (jobs == '0);
    assign drained[q] = !enable_q[q] && !flush_busy[q] && (jobs == '0) &&
        (ctx_regs_sq_head[q] == sq_tail_q[q]) && !ctx_regs_head_valid[q] && !ctx_regs_fetch_busy[q];

    // A doorbell in the cycle of an acceptance of its queue is checked against
    // SQ_HEAD as that acceptance leaves it. We advance the index here rather
    // than hold off the grant, and the extra mux sits on the register side,
    // off the PWDATA path.
    assign accept_here = accept_valid && (accept_queue == QueueIdW'(q));
    assign sq_head_next = ring_next(ctx_regs_sq_head[q], sq_size_q[q]);
    assign sq_head_after = accept_here ? sq_head_next : ctx_regs_sq_head[q];

    // SQ_TAIL moves forward only, to at most a full ring past SQ_HEAD. We
    // measure both indices from SQ_HEAD, so the PWDATA side needs one
    // subtraction and the posted count is ready early.
    assign new_sq_tail = RingIdxW'(merge(32'(sq_tail_q[q]), pwdata, pstrb));
    assign sq_posted = ring_dist(sq_tail_q[q], sq_head_after, sq_size_q[q]);
    assign sq_ahead = ring_dist(new_sq_tail, sq_head_after, sq_size_q[q]);
    assign sq_tail_bad[q] = (wide_idx_t'(new_sq_tail) > sq_mask) || (sq_ahead > sq_slots) ||
        (sq_ahead < sq_posted);

    // CQ_HEAD moves forward only, up to CQ_TAIL. Free slots then only grow
    // between the arbiter's sample and its acceptance, two cycles later.
    assign new_cq_head = RingIdxW'(merge(32'(cq_head_q[q]), pwdata, pstrb));
    assign cq_unread = ring_dist(cq_tail_q[q], cq_head_q[q], cq_size_q[q]);
    assign cq_step = ring_dist(new_cq_head, cq_head_q[q], cq_size_q[q]);
    assign cq_head_bad[q] = (wide_idx_t'(new_cq_head) > cq_mask) || (cq_step > cq_unread);

    // A slot is free when fewer than a ring's worth are reserved past the consumer
    assign cq_used = ring_dist(cq_reserve_q[q], cq_head_q[q], cq_size_q[q]);
    assign slot_free[q] = cq_used < cq_slots;

    assign cq_base[q] = {cq_base_q[q], 4'b0000};
    assign sq_base[q] = {sq_base_q[q], 6'b000000};
  end

  // Queue page read data and access errors
  always_comb begin
    read_data = '0;
    error = 1'b0;
    case (queue_offset)
      OffQCtrl: read_data = {20'b0, weight_q[sel], 6'b0, pause[sel], enable_q[sel]};
      OffQCmd: ;
      OffQStatus: begin
        read_data = {
          16'b0,
          in_flight[sel],
          4'b0,
          resume_pending[sel],
          ctx_regs_head_valid[sel],
          flush_busy[sel],
          drained[sel]
        };
        error = pwrite;
      end
      OffSqBaseLo: begin
        read_data = {sq_base_q[sel][31:6], 6'b0};
        error = pwrite && !drained[sel];
      end
      OffSqBaseHi: begin
        read_data = 32'(sq_base_q[sel][AddrW-1:32]);
        error = pwrite && !drained[sel];
      end
      OffSqSize: begin
        read_data = 32'(sq_size_q[sel]);
        error = pwrite && (!drained[sel] || (pstrb[0] && (pwdata[3:0] > RingLog2Max)));
      end
      OffSqTail: begin
        read_data = 32'(sq_tail_q[sel]);
        error = pwrite && sq_tail_bad[sel];
      end
      OffSqHead: begin
        read_data = 32'(ctx_regs_sq_head[sel]);
        error = pwrite;
      end
      OffCqBaseLo: begin
        read_data = {cq_base_q[sel][31:4], 4'b0};
        error = pwrite && !drained[sel];
      end
      OffCqBaseHi: begin
        read_data = 32'(cq_base_q[sel][AddrW-1:32]);
        error = pwrite && !drained[sel];
      end
      OffCqSize: begin
        read_data = 32'(cq_size_q[sel]);
        error = pwrite && (!drained[sel] || (pstrb[0] && (pwdata[3:0] > RingLog2Max)));
      end
      OffCqTail: begin
        read_data = 32'(cq_tail_q[sel]);
        error = pwrite;
      end
      OffCqHead: begin
        read_data = 32'(cq_head_q[sel]);
        error = pwrite && cq_head_bad[sel];
      end
      OffIrqCoalesce: read_data = {coalesce_timer_q[sel], 8'b0, coalesce_count_q[sel]};
      OffStatDone: begin
        read_data = stat_done_q[sel];
        error = pwrite;
      end
      OffStatError: begin
        read_data = stat_error_q[sel];
        error = pwrite;
      end
      default: error = 1'b1;
    endcase
  end

  // Queue registers and ring indices
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic        queue_write;
    logic [31:0] merged;

    assign queue_write = write && queue_onehot[q];
    assign cmd_write[q] = queue_write && (queue_offset == OffQCmd);
    assign pause_write[q] = queue_write && (queue_offset == OffQCtrl) && pstrb[0];

    // Raw access decode for the arbiter, so a flush or tail write holds off a
    // grant that would otherwise be decided in the same cycle
    assign tail_access[q] = access && pwrite && queue_onehot[q] && (queue_offset == OffSqTail);
    assign flush_access[q] = access && pwrite && queue_onehot[q] && (queue_offset == OffQCmd) &&
        pwdata[0] && pstrb[0];

    // A ring move or resize restarts the submission indices in the context unit too
    assign sq_clear[q] = queue_write && ((queue_offset == OffSqBaseLo) ||
        (queue_offset == OffSqBaseHi) || (queue_offset == OffSqSize));

    always_comb begin
      merged = '0;
      case (queue_offset)
        OffQCtrl: merged = merge({20'b0, weight_q[q], 6'b0, pause[q], enable_q[q]}, pwdata, pstrb);
        OffSqBaseLo: merged = merge({sq_base_q[q][31:6], 6'b0}, pwdata, pstrb);
        OffSqBaseHi: merged = merge(32'(sq_base_q[q][AddrW-1:32]), pwdata, pstrb);
        OffSqSize: merged = merge(32'(sq_size_q[q]), pwdata, pstrb);
        OffSqTail: merged = merge(32'(sq_tail_q[q]), pwdata, pstrb);
        OffCqBaseLo: merged = merge({cq_base_q[q][31:4], 4'b0}, pwdata, pstrb);
        OffCqBaseHi: merged = merge(32'(cq_base_q[q][AddrW-1:32]), pwdata, pstrb);
        OffCqSize: merged = merge(32'(cq_size_q[q]), pwdata, pstrb);
        OffCqHead: merged = merge(32'(cq_head_q[q]), pwdata, pstrb);
        OffIrqCoalesce:
        merged = merge({coalesce_timer_q[q], 8'b0, coalesce_count_q[q]}, pwdata, pstrb);
        default: merged = '0;
      endcase
    end

    // Software-owned fields
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q[q]         <= 1'b0;
        weight_q[q]         <= 4'd1;
        sq_base_q[q]        <= '0;
        sq_size_q[q]        <= '0;
        sq_tail_q[q]        <= '0;
        cq_base_q[q]        <= '0;
        cq_size_q[q]        <= '0;
        coalesce_count_q[q] <= 8'd1;
        coalesce_timer_q[q] <= '0;
      end else begin
        if (queue_write) begin
          case (queue_offset)
            OffQCtrl: begin
              enable_q[q] <= merged[0];
              weight_q[q] <= (merged[11:8] == '0) ? 4'd1 : merged[11:8];
            end
            OffSqBaseLo: begin
              sq_base_q[q][31:6] <= merged[31:6];
              sq_tail_q[q]       <= '0;
            end
            OffSqBaseHi: begin
              sq_base_q[q][AddrW-1:32] <= merged[AddrW-33:0];
              sq_tail_q[q]             <= '0;
            end
            OffSqSize: begin
              sq_size_q[q] <= merged[3:0];
              sq_tail_q[q] <= '0;
            end
            OffSqTail: sq_tail_q[q] <= merged[RingIdxW-1:0];
            OffCqBaseLo: cq_base_q[q][31:4] <= merged[31:4];
            OffCqBaseHi: cq_base_q[q][AddrW-1:32] <= merged[AddrW-33:0];
            OffCqSize: cq_size_q[q] <= merged[3:0];
            OffIrqCoalesce: begin
              coalesce_count_q[q] <= (merged[7:0] == '0) ? 8'd1 : merged[7:0];
              coalesce_timer_q[q] <= merged[31:16];
            end
            default: ;
          endcase
        end
      end
    end

    // Completion ring indices, cleared when the ring is moved or resized
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cq_tail_q[q]    <= '0;
        cq_head_q[q]    <= '0;
        cq_reserve_q[q] <= '0;
        cq_write_q[q]   <= '0;
        stat_done_q[q]  <= '0;
        stat_error_q[q] <= '0;
      end else if (queue_write && ((queue_offset == OffCqSize) ||
                                   (queue_offset == OffCqBaseLo) || (queue_offset == OffCqBaseHi))) begin
        cq_tail_q[q]    <= '0;
        cq_head_q[q]    <= '0;
        cq_reserve_q[q] <= '0;
        cq_write_q[q]   <= '0;
      end else begin
        if (queue_write && (queue_offset == OffCqHead)) begin
          cq_head_q[q] <= merged[RingIdxW-1:0];
        end
        if (accept_valid && (accept_queue == QueueIdW'(q))) begin
          cq_reserve_q[q] <= ring_next(cq_reserve_q[q], cq_size_q[q]);
        end
        if (take_valid && (take_queue == QueueIdW'(q))) begin
          cq_write_q[q] <= ring_next(cq_write_q[q], cq_size_q[q]);
        end
        if (done_valid && (done_queue == QueueIdW'(q))) begin
          cq_tail_q[q] <= ring_next(cq_tail_q[q], cq_size_q[q]);
          if (done_ok) begin
            stat_done_q[q] <= stat_done_q[q] + 1'b1;
            if (done_bad_status) begin
              stat_error_q[q] <= stat_error_q[q] + 1'b1;
            end
          end
        end
      end
    end
  end

  assign enable = enable_q;
  assign weight = weight_q;
  assign sq_size = sq_size_q;
  assign sq_tail = sq_tail_q;
  assign cq_size = cq_size_q;
  assign cq_tail = cq_tail_q;
  assign cq_head = cq_head_q;
  assign cq_reserve = cq_reserve_q;
  assign cq_write = cq_write_q;
  assign coalesce_count = coalesce_count_q;
  assign coalesce_timer = coalesce_timer_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Queue numbers need fewer bits in small builds
  logic unused_queue_bits;
  assign unused_queue_bits = ^queue_sel;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
