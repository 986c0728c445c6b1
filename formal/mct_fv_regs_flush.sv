// Proof and simulation harness for mct_regs_flush
module mct_fv_regs_flush
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 2,
    parameter int unsigned SizeLog2  = 2,
    parameter int unsigned CqSlots   = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  // Spacing of mct_regs_wrr between acceptances
  localparam int unsigned AcceptGap = 5;
  localparam int unsigned JobsW = $clog2(CqSlots + 1);

  typedef logic [RingIdxW-1:0] index_t;

  localparam index_t LastIndex = index_t'((2 << SizeLog2) - 1);
  localparam index_t Entries = index_t'(1 << SizeLog2);

  // APB writes, one access every other cycle; kind 0 is Q_CMD, 1 Q_CTRL, 2 SQ_TAIL
  logic                   access_q;
  logic                   access;
  logic   [          1:0] kind;
  logic   [NumQueues-1:0] queue_onehot;
  logic   [NumQueues-1:0] cmd_write;
  logic   [NumQueues-1:0] pause_write;
  logic   [NumQueues-1:0] tail_access;
  logic                   cmd_flush;
  logic                   cmd_abort;
  logic                   pause_value;
  index_t                 new_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
    end else begin
      access_q <= access;
    end
  end

  assign access = stim[0] && !access_q;
  assign kind = stim[2:1];
  assign queue_onehot = (NumQueues > 1) ? NumQueues'(1) << stim[3] : NumQueues'(1);
  assign cmd_write = (access && kind == 2'd0) ? queue_onehot : '0;
  assign pause_write = (access && kind == 2'd1 && stim[6]) ? queue_onehot : '0;
  assign tail_access = (access && kind == 2'd2) ? queue_onehot : '0;
  assign cmd_flush = stim[4];
  assign cmd_abort = stim[5];
  assign pause_value = stim[7];
  assign new_tail = index_t'(stim[12:9]);

  // Ring and completion state of every queue
  index_t [NumQueues-1:0]            head_q;
  index_t [NumQueues-1:0]            tail_q;
  logic   [NumQueues-1:0][JobsW-1:0] jobs_q;
  logic   [NumQueues-1:0]            slot_free;
  logic   [NumQueues-1:0]            slots_written;
  logic   [NumQueues-1:0]            done;
  logic   [NumQueues-1:0]            error_pause;
  logic   [NumQueues-1:0]            fetch_busy;

  logic   [NumQueues-1:0]            pause;
  logic   [NumQueues-1:0]            resume_pending;
  logic   [NumQueues-1:0]            flush_busy;
  logic   [NumQueues-1:0]            flush_ready;
  logic   [NumQueues-1:0]            regs_ctx_abort;

  // Arbiter: a decision one cycle, its acceptance the next, at least AcceptGap
  // quiet cycles between acceptances
  logic   [          2:0]            quiet_q;
  logic                              decided_q;
  logic   [NumQueues-1:0]            decided_queue_q;
  logic                              decided_flush_q;
  logic   [NumQueues-1:0]            candidate;
  logic   [NumQueues-1:0]            pick;
  logic                              decide;
  logic   [NumQueues-1:0]            accept;

  for (genvar q = 0; q < NumQueues; q++) begin : g_candidate
    assign candidate[q] = flush_ready[q] || (!flush_busy[q] && !pause[q] &&
        !(cmd_write[q] && cmd_flush) && (head_q[q] != tail_q[q]) && slot_free[q]);
  end

  assign pick = (NumQueues > 1 && stim[16]) ? NumQueues'(1) << (NumQueues - 1) : NumQueues'(1);
  assign decide = stim[15] && !decided_q && (quiet_q >= 3'(AcceptGap - 1)) &&
      ((candidate & pick) != '0);

  // A normal acceptance still needs its descriptor, the flush acceptance is the unit's own call
  for (genvar q = 0; q < NumQueues; q++) begin : g_accept
    assign accept[q] = decided_q && decided_queue_q[q] &&
        (decided_flush_q || (head_q[q] != tail_q[q]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q         <= 3'(AcceptGap);
      decided_q       <= 1'b0;
      decided_queue_q <= '0;
      decided_flush_q <= 1'b0;
    end else begin
      decided_q <= decide;
      if (decide) begin
        decided_queue_q <= pick;
        decided_flush_q <= (flush_busy & pick) != '0;
      end
      if (accept != '0) begin
        quiet_q <= '0;
      end else if (quiet_q != 3'(AcceptGap)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  logic [NumQueues-1:0] tail_moves;

  for (genvar q = 0; q < NumQueues; q++) begin : g_ring
    logic   tail_accepted;
    index_t head_after;

    // SQ_TAIL moves forward only, to at most a ring past SQ_HEAD as an
    // acceptance in the same cycle leaves it, as the register file checks it
    assign head_after = accept[q] ? ((head_q[q] + 1'b1) & LastIndex) : head_q[q];
    assign tail_accepted = tail_access[q] && (new_tail <= LastIndex) &&
        (((new_tail - tail_q[q]) & LastIndex) <= Entries - ((tail_q[q] - head_after) & LastIndex));
    assign tail_moves[q] = tail_accepted && (new_tail != tail_q[q]);

    assign done[q] = stim[17] && (NumQueues == 1 || stim[18] == 1'(q)) && (jobs_q[q] != '0);
    assign error_pause[q] = done[q] && stim[13];
    assign fetch_busy[q] = stim[20+q];
    assign slot_free[q] = jobs_q[q] < JobsW'(CqSlots);
    assign slots_written[q] = (jobs_q[q] == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[q] <= '0;
        tail_q[q] <= '0;
        jobs_q[q] <= '0;
      end else begin
        if (accept[q]) begin
          head_q[q] <= (head_q[q] + 1'b1) & LastIndex;
        end
        if (tail_accepted) begin
          tail_q[q] <= new_tail;
        end
        if (accept[q] && !done[q] && slot_free[q]) begin
          jobs_q[q] <= jobs_q[q] + 1'b1;
        end else if (done[q] && !accept[q]) begin
          jobs_q[q] <= jobs_q[q] - 1'b1;
        end
      end
    end
  end

  mct_regs_flush #(
      .NumQueues(NumQueues)
  ) u_flush (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_write          (cmd_write),
      .cmd_flush          (cmd_flush),
      .cmd_abort          (cmd_abort),
      .pause_write        (pause_write),
      .pause_value        (pause_value),
      .error_pause        (error_pause),
      .tail_access        (tail_access),
      .sq_tail            (tail_q),
      .ctx_regs_sq_head   (head_q),
      .ctx_regs_fetch_busy(fetch_busy),
      .slot_free          (slot_free),
      .slots_written      (slots_written),
      .pause              (pause),
      .resume_pending     (resume_pending),
      .flush_busy         (flush_busy),
      .flush_ready        (flush_ready),
      .regs_ctx_abort     (regs_ctx_abort)
  );

  // Expected pause and pending resume, and what each cycle left for the next
  logic [NumQueues-1:0] start_ok;
  logic [NumQueues-1:0] rise_ok;
  logic [NumQueues-1:0] end_ok;
  logic [NumQueues-1:0] progress_ok;
  logic [NumQueues-1:0] take_ok;
  logic [NumQueues-1:0] ready_ok;
  logic [NumQueues-1:0] pause_ok;
  logic [NumQueues-1:0] pending_ok;
  logic [NumQueues-1:0] abort_ok;
  logic [NumQueues-1:0] ended;
  logic [NumQueues-1:0] finishable;
  logic [NumQueues-1:0] start_now;
  logic [NumQueues-1:0] abort_now;

  for (genvar q = 0; q < NumQueues; q++) begin : g_check
    logic   busy_q;
    logic   start_q;
    logic   error_q;
    logic   pause_write_q;
    logic   pause_value_q;
    logic   abort_q;
    logic   finishable_q;
    logic   tail_access_q;
    index_t tail_before_q;
    logic   pause_ref_q;
    logic   pending_ref_q;
    logic   resume_at_end;
    logic   pause_ref;
    logic   pending_ref;

    assign finishable[q] = (head_q[q] == tail_q[q]) && slots_written[q];
    assign start_now[q]  = cmd_write[q] && cmd_flush && !flush_busy[q];
    assign abort_now[q]  = cmd_write[q] && (cmd_flush || cmd_abort) && !flush_busy[q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q        <= 1'b0;
        start_q       <= 1'b0;
        error_q       <= 1'b0;
        pause_write_q <= 1'b0;
        pause_value_q <= 1'b0;
        abort_q       <= 1'b0;
        finishable_q  <= 1'b0;
        tail_access_q <= 1'b0;
        tail_before_q <= '0;
        pause_ref_q   <= 1'b0;
        pending_ref_q <= 1'b0;
      end else begin
        busy_q        <= flush_busy[q];
        start_q       <= start_now[q];
        error_q       <= error_pause[q];
        pause_write_q <= pause_write[q];
        pause_value_q <= pause_value;
        abort_q       <= abort_now[q];
        finishable_q  <= finishable[q];
        tail_access_q <= tail_access[q];
        tail_before_q <= tail_q[q];
        pause_ref_q   <= pause_ref;
        pending_ref_q <= pending_ref;
      end
    end

    // A resume during a flush waits for its end, a pause write cancels it, and a
    // failed completion write pauses the queue and drops it
    assign resume_at_end = pause_write_q ? !pause_value_q : pending_ref_q;
    assign pause_ref = error_q || start_q ||
        (busy_q ? (flush_busy[q] || !resume_at_end) : (pause_write_q ? pause_value_q : pause_ref_q));
    assign pending_ref = !error_q && !start_q && busy_q && flush_busy[q] &&
        (pause_write_q ? !pause_value_q : pending_ref_q);

    assign ended[q] = busy_q && !flush_busy[q];
    assign start_ok[q] = !start_q || (flush_busy[q] && pause[q]);
    assign rise_ok[q] = busy_q || !flush_busy[q] || start_q;
    assign end_ok[q] = !ended[q] || (finishable_q && (tail_q[q] == tail_before_q));
    assign progress_ok[q] = !(busy_q && finishable_q && !tail_access_q) || !flush_busy[q];
    assign take_ok[q] = !(accept[q] && decided_flush_q) ||
        ((head_q[q] != tail_q[q]) && slot_free[q]);
    assign ready_ok[q] = !flush_ready[q] || flush_busy[q];
    assign pause_ok[q] = pause[q] == pause_ref;
    assign pending_ok[q] = resume_pending[q] == pending_ref;
    assign abort_ok[q] = regs_ctx_abort[q] == abort_q;
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_start :
  assert property (@(posedge clk) !rst_n || (start_ok & rise_ok) == '1);
  a_end :
  assert property (@(posedge clk) !rst_n || end_ok == '1);
  a_progress :
  assert property (@(posedge clk) !rst_n || progress_ok == '1);
  a_take :
  assert property (@(posedge clk) !rst_n || (take_ok & ready_ok) == '1);
  a_pause :
  assert property (@(posedge clk) !rst_n || (pause_ok & pending_ok) == '1);
  a_abort :
  assert property (@(posedge clk) !rst_n || abort_ok == '1);
`else
  // Every term is a module-level vector, because Verilator 5.052 sampled nets
  // declared inside a generate loop after the clock edge in our runs
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      start_now
  ) & ~(flush_busy & pause)) == '0);
  a_rise :
  assert property (@(posedge clk) disable iff (!rst_n) (flush_busy & ~$past(
      flush_busy
  ) & ~$past(
      start_now
  )) == '0);
  a_end :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      flush_busy & (~finishable | tail_moves)
  ) & ~flush_busy) == '0);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      flush_busy & finishable & ~tail_access
  ) & flush_busy) == '0);
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) (take_ok & ready_ok) == '1);
  a_pause :
  assert property (@(posedge clk) disable iff (!rst_n) (pause_ok & pending_ok) == '1);
  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ctx_abort == $past(abort_now));
`endif

endmodule
