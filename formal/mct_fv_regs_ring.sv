// Proof and simulation harness for mct_regs_ring
module mct_fv_regs_ring
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues         = 2,
    parameter int unsigned MaxSizeLog2       = 2,
    parameter bit          SameCycleDoorbell = 1'b0,
    parameter bit          MoveBack          = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  // Queue page offsets from the register map
  localparam logic [5:0] OffQCtrl = 6'h00;
  localparam logic [5:0] OffQStatus = 6'h08;
  localparam logic [5:0] OffSqBaseLo = 6'h0C;
  localparam logic [5:0] OffSqBaseHi = 6'h10;
  localparam logic [5:0] OffSqSize = 6'h14;
  localparam logic [5:0] OffSqTail = 6'h18;
  localparam logic [5:0] OffCqBaseLo = 6'h20;
  localparam logic [5:0] OffCqBaseHi = 6'h24;
  localparam logic [5:0] OffCqSize = 6'h28;
  localparam logic [5:0] OffCqHead = 6'h30;
  localparam logic [3:0] LargestSizeLog2 = 4'd12;

  typedef logic [RingIdxW-1:0] index_t;
  typedef logic [RingIdxW:0] count_t;

  // Wrap-bit arithmetic of a ring of 2^size_log2 entries
  function automatic index_t last_index(logic [3:0] size_log2);
    return index_t'((count_t'(2) << size_log2) - 1'b1);
  endfunction

  function automatic count_t entries(logic [3:0] size_log2);
    return count_t'(1) << size_log2;
  endfunction

  function automatic count_t distance(index_t ahead, index_t behind, logic [3:0] size_log2);
    return count_t'((ahead - behind) & last_index(size_log2));
  endfunction

  function automatic index_t advance(index_t index, logic [3:0] size_log2);
    return (index + 1'b1) & last_index(size_log2);
  endfunction

  // APB side, one access every other cycle as behind the real port
  logic                   access_q;
  logic                   access;
  logic                   pwrite;
  logic   [ QueueIdW-1:0] queue_sel;
  logic   [NumQueues-1:0] queue_onehot;
  logic   [          5:0] queue_offset;
  logic   [          3:0] pstrb;
  logic   [         31:0] pwdata_any;
  logic   [          3:0] size_field;
  logic   [         31:0] pwdata;
  logic                   size_offset;
  logic                   error;
  logic                   write;
  logic   [         31:0] read_data;
  logic                   move_back;
  logic                   doorbell;
  index_t                 back_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
    end else begin
      access_q <= access;
    end
  end

  assign pwrite = stim[1];
  assign queue_sel = (NumQueues > 1) ? QueueIdW'(stim[2]) : '0;
  assign queue_onehot = NumQueues'(1) << queue_sel;
  assign queue_offset = stim[3] ? (stim[4] ? OffSqTail : OffCqHead) : {stim[8:5], 2'b00};
  assign pstrb = (stim[9] && !move_back) ? stim[13:10] : 4'hF;

  // Index values are mostly small, so that random runs hit the ring limits
  assign pwdata_any = stim[14] ? {stim[63:58], stim[63:51], stim[50:38]} : 32'(stim[18:15]);

  // Sizes stay small or are one of the refused values 13 to 15
  assign size_offset = (queue_offset == OffSqSize) || (queue_offset == OffCqSize);
  assign size_field = stim[19] ? ((stim[21:20] == 2'd3) ? 4'd15 : 4'd13 + 4'(stim[21:20])) :
      ((32'(stim[21:20]) > MaxSizeLog2) ? 4'(MaxSizeLog2) : 4'(stim[21:20]));
  // The two switches steer random runs into the same-cycle doorbell and the
  // backward doorbell, which plain stimulus rarely meets. With MoveBack half of
  // the doorbells move their index back by one or two, or write CQ_HEAD as
  // CQ_TAIL + size. With SameCycleDoorbell acceptances come only alongside a
  // doorbell of their queue.
  assign move_back = MoveBack && stim[35] &&
      ((queue_offset == OffCqHead) || (queue_offset == OffSqTail));
  assign pwdata = move_back ? 32'(back_index) : size_offset ? {pwdata_any[31:4], size_field} :
      pwdata_any;

  assign write = access && pwrite && !error;

  assign access = stim[0] && !access_q;
  assign doorbell = access && pwrite && ((queue_offset == OffSqTail) ||
      (queue_offset == OffCqHead));

  // Context unit and flush unit status, each flipped now and then
  logic [NumQueues-1:0] head_valid_q;
  logic [NumQueues-1:0] fetch_busy_q;
  logic [NumQueues-1:0] flush_busy_q;
  logic [NumQueues-1:0] pause_q;
  logic [NumQueues-1:0] resume_pending_q;

  for (genvar q = 0; q < NumQueues; q++) begin : g_status
    logic flip;

    assign flip = stim[30] && (NumQueues == 1 || stim[34] == 1'(q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[q]     <= 1'b0;
        fetch_busy_q[q]     <= 1'b0;
        flush_busy_q[q]     <= 1'b0;
        pause_q[q]          <= 1'b0;
        resume_pending_q[q] <= 1'b0;
      end else if (flip) begin
        case (stim[33:31])
          3'd0: head_valid_q[q] <= !head_valid_q[q];
          3'd1: fetch_busy_q[q] <= !fetch_busy_q[q];
          3'd2: flush_busy_q[q] <= !flush_busy_q[q];
          3'd3: pause_q[q] <= !pause_q[q];
          3'd4: resume_pending_q[q] <= !resume_pending_q[q];
          default: ;
        endcase
      end
    end
  end

  // Reference state of every queue
  logic   [NumQueues-1:0]      ref_enable_q;
  logic   [NumQueues-1:0][3:0] ref_sq_size_q;
  logic   [NumQueues-1:0][3:0] ref_cq_size_q;
  index_t [NumQueues-1:0]      ref_sq_tail_q;
  index_t [NumQueues-1:0]      ref_sq_head_q;
  index_t [NumQueues-1:0]      ref_cq_head_q;
  index_t [NumQueues-1:0]      ref_cq_tail_q;
  index_t [NumQueues-1:0]      ref_cq_reserve_q;
  index_t [NumQueues-1:0]      ref_cq_write_q;

  // Acceptances, taken records and written records that the queue state allows.
  // Like the queue manager, we accept on a sample of the queue state taken two
  // cycles earlier, with no acceptance of that queue in between.
  logic                        accept_valid;
  logic   [ QueueIdW-1:0]      accept_queue;
  logic                        take_valid;
  logic   [ QueueIdW-1:0]      take_queue;
  logic                        done_valid;
  logic   [ QueueIdW-1:0]      done_queue;
  logic   [NumQueues-1:0]      accept_allowed;
  logic   [NumQueues-1:0]      accept_sample;
  logic   [NumQueues-1:0]      sample_q1;
  logic   [NumQueues-1:0]      sample_q2;
  logic   [NumQueues-1:0]      accepted_q1;
  logic   [NumQueues-1:0]      accepted_q2;
  logic   [NumQueues-1:0]      take_allowed;
  logic   [NumQueues-1:0]      done_allowed;

  assign accept_queue = (NumQueues > 1) ? QueueIdW'(stim[23]) : '0;
  assign take_queue = (NumQueues > 1) ? QueueIdW'(stim[25]) : '0;
  assign done_queue = (NumQueues > 1) ? QueueIdW'(stim[27]) : '0;
  assign accept_valid = stim[22] && accept_allowed[accept_queue[0]] &&
      (!SameCycleDoorbell || (doorbell && (accept_queue == queue_sel)));

  // Index of a backward doorbell
  logic   [3:0] back_size;
  index_t       back_raw;

  always_comb begin
    if (queue_offset == OffSqTail) begin
      back_size = ref_sq_size_q[queue_sel[0]];
      back_raw  = ref_sq_tail_q[queue_sel[0]] - 1'b1 - index_t'(stim[36]);
    end else if (stim[36]) begin
      back_size = ref_cq_size_q[queue_sel[0]];
      back_raw  = ref_cq_tail_q[queue_sel[0]] + index_t'(entries(back_size));
    end else begin
      back_size = ref_cq_size_q[queue_sel[0]];
      back_raw  = ref_cq_head_q[queue_sel[0]] - 1'b1 - index_t'(stim[37]);
    end
  end

  assign back_index = back_raw & last_index(back_size);

  assign accept_allowed = sample_q2 & ~accepted_q1 & ~accepted_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q1   <= '0;
      sample_q2   <= '0;
      accepted_q1 <= '0;
      accepted_q2 <= '0;
    end else begin
      sample_q1   <= accept_sample;
      sample_q2   <= sample_q1;
      accepted_q1 <= accept_valid ? NumQueues'(1) << accept_queue : '0;
      accepted_q2 <= accepted_q1;
    end
  end

  assign take_valid = stim[24] && take_allowed[take_queue[0]];
  assign done_valid = stim[26] && done_allowed[done_queue[0]];

  logic   [NumQueues-1:0]            cmd_write;
  logic   [NumQueues-1:0]            pause_write;
  logic   [NumQueues-1:0]            tail_access;
  logic   [NumQueues-1:0]            flush_access;
  logic   [NumQueues-1:0]            enable;
  logic   [NumQueues-1:0][      3:0] weight;
  logic   [NumQueues-1:0][AddrW-1:0] sq_base;
  logic   [NumQueues-1:0][      3:0] sq_size;
  index_t [NumQueues-1:0]            sq_tail;
  logic   [NumQueues-1:0]            sq_clear;
  logic   [NumQueues-1:0][AddrW-1:0] cq_base;
  logic   [NumQueues-1:0][      3:0] cq_size;
  index_t [NumQueues-1:0]            cq_tail;
  index_t [NumQueues-1:0]            cq_head;
  index_t [NumQueues-1:0]            cq_reserve;
  index_t [NumQueues-1:0]            cq_write;
  logic   [NumQueues-1:0][      7:0] coalesce_count;
  logic   [NumQueues-1:0][     15:0] coalesce_timer;
  logic   [NumQueues-1:0]            slot_free;
  logic   [NumQueues-1:0]            slots_written;

  mct_regs_ring #(
      .NumQueues(NumQueues)
  ) u_ring (
      .clk                (clk),
      .rst_n              (rst_n),
      .access             (access),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .queue_onehot       (queue_onehot),
      .queue_sel          (queue_sel),
      .queue_offset       (queue_offset),
      .write              (write),
      .error              (error),
      .read_data          (read_data),
      .cmd_write          (cmd_write),
      .pause_write        (pause_write),
      .tail_access        (tail_access),
      .flush_access       (flush_access),
      .pause              (pause_q),
      .resume_pending     (resume_pending_q),
      .flush_busy         (flush_busy_q),
      .ctx_regs_sq_head   (ref_sq_head_q),
      .ctx_regs_head_valid(head_valid_q),
      .ctx_regs_fetch_busy(fetch_busy_q),
      .accept_valid       (accept_valid),
      .accept_queue       (accept_queue),
      .take_valid         (take_valid),
      .take_queue         (take_queue),
      .done_valid         (done_valid),
      .done_queue         (done_queue),
      .done_ok            (stim[28]),
      .done_bad_status    (stim[29]),
      .enable             (enable),
      .weight             (weight),
      .sq_base            (sq_base),
      .sq_size            (sq_size),
      .sq_tail            (sq_tail),
      .sq_clear           (sq_clear),
      .cq_base            (cq_base),
      .cq_size            (cq_size),
      .cq_tail            (cq_tail),
      .cq_head            (cq_head),
      .cq_reserve         (cq_reserve),
      .cq_write           (cq_write),
      .coalesce_count     (coalesce_count),
      .coalesce_timer     (coalesce_timer),
      .slot_free          (slot_free),
      .slots_written      (slots_written)
  );

  // Per-queue reference and checks
  logic   [NumQueues-1:0] refusal_expected;
  logic   [NumQueues-1:0] refusal_checked;
  logic   [NumQueues-1:0] indices_ok;
  logic   [NumQueues-1:0] clear_ok;
  logic   [NumQueues-1:0] free_ok;
  logic   [NumQueues-1:0] empty_full_ok;
  logic   [NumQueues-1:0] written_ok;
  logic   [NumQueues-1:0] occupancy_ok;
  count_t [NumQueues-1:0] in_flight;

  for (genvar q = 0; q < NumQueues; q++) begin : g_reference
    logic   selected;
    logic   drained;
    index_t new_sq_tail;
    index_t new_cq_head;
    logic   tail_refused;
    logic   head_refused;
    logic   size_refused;
    count_t sq_room;
    count_t cq_unread;
    logic   accepted;
    logic   accept_here;
    index_t sq_head_after;
    logic   sq_move;
    logic   cq_move;
    count_t cq_free;

    assign selected = access && pwrite && queue_onehot[q];

    // Drained: disabled, no flush, no job or completion write, nothing fetched or held
    assign in_flight[q] = distance(ref_cq_reserve_q[q], ref_cq_tail_q[q], ref_cq_size_q[q]);
    assign drained = !ref_enable_q[q] && !flush_busy_q[q] && (in_flight[q] == '0) &&
        (ref_sq_head_q[q] == ref_sq_tail_q[q]) && !head_valid_q[q] && !fetch_busy_q[q];

    // New index from the written byte lanes
    assign new_sq_tail = {
      pstrb[1] ? pwdata[12:8] : ref_sq_tail_q[q][12:8],
      pstrb[0] ? pwdata[7:0] : ref_sq_tail_q[q][7:0]
    };
    assign new_cq_head = {
      pstrb[1] ? pwdata[12:8] : ref_cq_head_q[q][12:8],
      pstrb[0] ? pwdata[7:0] : ref_cq_head_q[q][7:0]
    };

    // Doorbells move forward only. SQ_TAIL may advance by up to the free
    // descriptor slots, counted after an acceptance in the same cycle, and
    // CQ_HEAD by up to the records written and not yet read.
    assign accept_here = accept_valid && (accept_queue == QueueIdW'(q));
    assign sq_head_after = accept_here ? advance(
        ref_sq_head_q[q], ref_sq_size_q[q]
    ) : ref_sq_head_q[q];
    assign sq_room = entries(
        ref_sq_size_q[q]
    ) - distance(
        ref_sq_tail_q[q], sq_head_after, ref_sq_size_q[q]
    );
    assign cq_unread = distance(ref_cq_tail_q[q], ref_cq_head_q[q], ref_cq_size_q[q]);
    assign tail_refused = (new_sq_tail > last_index(
        ref_sq_size_q[q]
    )) || (distance(
        new_sq_tail, ref_sq_tail_q[q], ref_sq_size_q[q]
    ) > sq_room);
    assign head_refused = (new_cq_head > last_index(
        ref_cq_size_q[q]
    )) || (distance(
        new_cq_head, ref_cq_head_q[q], ref_cq_size_q[q]
    ) > cq_unread);
    assign size_refused = !drained || (pstrb[0] && (pwdata[3:0] > LargestSizeLog2));

    always_comb begin
      refusal_expected[q] = 1'b0;
      refusal_checked[q]  = selected;
      case (queue_offset)
        OffSqTail: refusal_expected[q] = tail_refused;
        OffCqHead: refusal_expected[q] = head_refused;
        OffSqSize, OffCqSize: refusal_expected[q] = size_refused;
        OffSqBaseLo, OffSqBaseHi, OffCqBaseLo, OffCqBaseHi: refusal_expected[q] = !drained;
        OffQCtrl: refusal_expected[q] = 1'b0;
        default: refusal_checked[q] = 1'b0;
      endcase
    end

    assign accepted = selected && refusal_checked[q] && !refusal_expected[q];
    assign sq_move = accepted && ((queue_offset == OffSqBaseLo) ||
        (queue_offset == OffSqBaseHi) || (queue_offset == OffSqSize));
    assign cq_move = accepted && ((queue_offset == OffCqBaseLo) ||
        (queue_offset == OffCqBaseHi) || (queue_offset == OffCqSize));

    // Acceptance needs a queue that may run, a descriptor and a completion slot
    assign cq_free = entries(
        ref_cq_size_q[q]
    ) - distance(
        ref_cq_reserve_q[q], ref_cq_head_q[q], ref_cq_size_q[q]
    );
    assign accept_sample[q] = (ref_enable_q[q] || flush_busy_q[q]) &&
        (ref_sq_head_q[q] != ref_sq_tail_q[q]) && (cq_free != '0);
    assign take_allowed[q] = ref_cq_write_q[q] != ref_cq_reserve_q[q];
    assign done_allowed[q] = ref_cq_tail_q[q] != ref_cq_write_q[q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_enable_q[q]     <= 1'b0;
        ref_sq_size_q[q]    <= '0;
        ref_sq_tail_q[q]    <= '0;
        ref_sq_head_q[q]    <= '0;
        ref_cq_size_q[q]    <= '0;
        ref_cq_head_q[q]    <= '0;
        ref_cq_tail_q[q]    <= '0;
        ref_cq_reserve_q[q] <= '0;
        ref_cq_write_q[q]   <= '0;
      end else begin
        if (accepted && (queue_offset == OffQCtrl) && pstrb[0]) begin
          ref_enable_q[q] <= pwdata[0];
        end

        // Submission ring; the context unit advances SQ_HEAD on acceptance
        if (sq_move) begin
          ref_sq_tail_q[q] <= '0;
          ref_sq_head_q[q] <= '0;
          if (queue_offset == OffSqSize && pstrb[0]) begin
            ref_sq_size_q[q] <= pwdata[3:0];
          end
        end else begin
          if (accepted && (queue_offset == OffSqTail)) begin
            ref_sq_tail_q[q] <= new_sq_tail;
          end
          if (accept_valid && (accept_queue == QueueIdW'(q))) begin
            ref_sq_head_q[q] <= advance(ref_sq_head_q[q], ref_sq_size_q[q]);
          end
        end

        // Completion ring
        if (cq_move) begin
          ref_cq_head_q[q]    <= '0;
          ref_cq_tail_q[q]    <= '0;
          ref_cq_reserve_q[q] <= '0;
          ref_cq_write_q[q]   <= '0;
          if (queue_offset == OffCqSize && pstrb[0]) begin
            ref_cq_size_q[q] <= pwdata[3:0];
          end
        end else begin
          if (accepted && (queue_offset == OffCqHead)) begin
            ref_cq_head_q[q] <= new_cq_head;
          end
          if (accept_valid && (accept_queue == QueueIdW'(q))) begin
            ref_cq_reserve_q[q] <= advance(ref_cq_reserve_q[q], ref_cq_size_q[q]);
          end
          if (take_valid && (take_queue == QueueIdW'(q))) begin
            ref_cq_write_q[q] <= advance(ref_cq_write_q[q], ref_cq_size_q[q]);
          end
          if (done_valid && (done_queue == QueueIdW'(q))) begin
            ref_cq_tail_q[q] <= advance(ref_cq_tail_q[q], ref_cq_size_q[q]);
          end
        end
      end
    end

    assign indices_ok[q] = (enable[q] == ref_enable_q[q]) && (sq_size[q] == ref_sq_size_q[q]) &&
        (sq_tail[q] == ref_sq_tail_q[q]) && (cq_size[q] == ref_cq_size_q[q]) &&
        (cq_head[q] == ref_cq_head_q[q]) && (cq_tail[q] == ref_cq_tail_q[q]) &&
        (cq_reserve[q] == ref_cq_reserve_q[q]) && (cq_write[q] == ref_cq_write_q[q]);
    assign clear_ok[q] = sq_clear[q] == sq_move;
    assign free_ok[q] = slot_free[q] == (cq_free != '0);
    assign written_ok[q] = slots_written[q] == (in_flight[q] == '0);

    // Equal indices are an empty ring, indices that differ in the wrap bit alone a full one
    assign empty_full_ok[q] = ((cq_reserve[q] != cq_head[q]) || slot_free[q]) &&
        ((cq_reserve[q] != (cq_head[q] ^ index_t'(entries(
        cq_size[q]
    )))) || !slot_free[q]);

    // No ring ever holds more than its size
    assign occupancy_ok[q] = (distance(
        sq_tail[q], ref_sq_head_q[q], sq_size[q]
    ) <= entries(
        sq_size[q]
    )) && (distance(
        cq_reserve[q], cq_head[q], cq_size[q]
    ) <= entries(
        cq_size[q]
    )) && (distance(
        cq_tail[q], cq_head[q], cq_size[q]
    ) <= entries(
        cq_size[q]
    )) && (distance(
        cq_reserve[q], cq_tail[q], cq_size[q]
    ) <= entries(
        cq_size[q]
    ));
  end

  // Jobs in flight in Q_STATUS
  logic in_flight_ok;

  assign in_flight_ok = (queue_offset != OffQStatus) ||
      (read_data[15:8] == 8'(in_flight[queue_sel[0]]));

  // A refused access must leave every software field as it was
  localparam int unsigned FieldsW = NumQueues * (1 + 4 + AddrW + 4 + RingIdxW + AddrW + 4 +
      RingIdxW + 8 + 16);

  logic [FieldsW-1:0] fields;
  logic [FieldsW-1:0] fields_q;
  logic               refused;
  logic               refused_q;

  assign fields = {
    enable,
    weight,
    sq_base,
    sq_size,
    sq_tail,
    cq_base,
    cq_size,
    cq_head,
    coalesce_count,
    coalesce_timer
  };
  assign refused = access && pwrite && error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
      fields_q  <= '0;
    end else begin
      refused_q <= refused;
      fields_q  <= fields;
    end
  end

  logic refusal_ok;
  logic unchanged_ok;

  assign refusal_ok   = (refusal_checked & (refusal_expected ^ {NumQueues{error}})) == '0;
  assign unchanged_ok = !refused_q || (fields == fields_q);

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_indices :
  assert property (@(posedge clk) !rst_n || indices_ok == '1);
  a_refusal :
  assert property (@(posedge clk) !rst_n || refusal_ok);
  a_unchanged :
  assert property (@(posedge clk) !rst_n || unchanged_ok);
  a_clear :
  assert property (@(posedge clk) !rst_n || clear_ok == '1);
  a_free :
  assert property (@(posedge clk) !rst_n || free_ok == '1);
  a_empty_full :
  assert property (@(posedge clk) !rst_n || empty_full_ok == '1);
  a_written :
  assert property (@(posedge clk) !rst_n || (written_ok == '1 && in_flight_ok));
  a_occupancy :
  assert property (@(posedge clk) !rst_n || occupancy_ok == '1);
`else
  a_indices :
  assert property (@(posedge clk) disable iff (!rst_n) indices_ok == '1);
  a_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) access && pwrite |-> refusal_ok);
  a_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> fields == fields_q);
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_ok == '1);
  a_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_ok == '1);
  a_empty_full :
  assert property (@(posedge clk) disable iff (!rst_n) empty_full_ok == '1);
  a_written :
  assert property (@(posedge clk) disable iff (!rst_n) written_ok == '1 && in_flight_ok);
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_ok == '1);
`endif

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{cmd_write, pause_write, tail_access, flush_access};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
