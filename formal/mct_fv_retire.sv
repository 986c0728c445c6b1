// Proof and simulation harness for the per-queue completion order of mct_desc_ctx_retire
module mct_fv_retire
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
#(
    parameter int unsigned NumQueues = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  // At most four completions owed per queue keep the state small, and
  // submission rings of 1 to 8 entries make the FLUSHED runs wrap.
  localparam int unsigned CqSlots = 4;
  localparam int unsigned MaxSizeLog2 = 3;
  localparam int unsigned SeqW = 4;
  localparam int unsigned QueueSelW = (NumQueues > 2) ? 2 : 1;

  typedef logic [RingSlotW-1:0] slot_t;
  typedef logic [SeqW-1:0] seq_t;

  logic                                  accept_valid;
  logic                                  accept_flush;
  logic         [ QueueIdW-1:0]          accept_queue;
  order_entry_t                          accept_entry;
  ctx_error_t                            accept_error;
  slot_t                                 accept_sq_index;
  logic         [NumQueues-1:0][    3:0] size_log2_q;
  logic         [NumQueues-1:0]          error_room;
  logic                                  retire_empty;
  logic         [ JobSlots-1:0]          decode_ready;
  logic         [ JobSlotW-1:0]          decode_read_slot;
  cpl_t                                  decode_read_cpl;
  code_e                                 decode_read_code;
  logic                                  decode_taken;
  logic         [ EncSlots-1:0]          encode_ready;
  logic         [ EncSlotW-1:0]          encode_read_slot;
  cpl_t                                  encode_read_cpl;
  code_e                                 encode_read_code;
  logic                                  encode_taken;
  logic                                  cpl_valid;
  logic                                  cpl_ready;
  logic         [ QueueIdW-1:0]          cpl_queue;
  cpl_t                                  cpl;
  code_e                                 cpl_code;

  mct_desc_ctx_retire #(
      .NumQueues(NumQueues)
  ) u_retire (
      .clk                  (clk),
      .rst_n                (rst_n),
      .accept_valid         (accept_valid),
      .accept_flush         (accept_flush),
      .accept_queue         (accept_queue),
      .accept_entry         (accept_entry),
      .accept_error         (accept_error),
      .accept_sq_index      (accept_sq_index),
      .regs_ctx_sq_size_log2(size_log2_q),
      .error_room           (error_room),
      .retire_empty         (retire_empty),
      .decode_ready         (decode_ready),
      .decode_read_slot     (decode_read_slot),
      .decode_read_cpl      (decode_read_cpl),
      .decode_read_code     (decode_read_code),
      .decode_taken         (decode_taken),
      .encode_ready         (encode_ready),
      .encode_read_slot     (encode_read_slot),
      .encode_read_cpl      (encode_read_cpl),
      .encode_read_code     (encode_read_code),
      .encode_taken         (encode_taken),
      .ctx_regs_cpl_valid   (cpl_valid),
      .ctx_regs_cpl_ready   (cpl_ready),
      .ctx_regs_cpl_queue   (cpl_queue),
      .ctx_regs_cpl         (cpl),
      .ctx_regs_cpl_code    (cpl_code)
  );

  // Per-queue ring and completion bookkeeping
  seq_t  [NumQueues-1:0] accept_seq_q;
  seq_t  [NumQueues-1:0] cpl_seq_q;
  seq_t  [NumQueues-1:0] normal_owed_q;
  slot_t [NumQueues-1:0] sq_slot_q;
  slot_t [NumQueues-1:0] cpl_slot_q;
  seq_t  [NumQueues-1:0] owed;
  slot_t [NumQueues-1:0] slot_mask;

  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    assign owed[queue] = accept_seq_q[queue] - cpl_seq_q[queue];
    assign slot_mask[queue] = slot_t'((1 << size_log2_q[queue]) - 1);
  end

  // Job table and encoder slots whose completion is owed
  logic  [JobSlots-1:0]               decode_owed_q;
  seq_t  [JobSlots-1:0]               decode_seq_q;
  slot_t [JobSlots-1:0]               decode_sq_q;
  logic  [JobSlots-1:0][QueueIdW-1:0] decode_queue_q;
  logic  [EncSlots-1:0]               encode_owed_q;
  seq_t  [EncSlots-1:0]               encode_seq_q;
  slot_t [EncSlots-1:0]               encode_sq_q;
  logic  [EncSlots-1:0][QueueIdW-1:0] encode_queue_q;

  // Acceptance as the queue manager and job table allow it
  logic [QueueSelW-1:0] pick;
  logic                 queue_legal;
  logic [1:0]           kind;
  logic [JobSlotW-1:0]  decode_slot;
  logic [EncSlotW-1:0]  encode_slot;
  logic                 flush_try;
  logic                 room;

  assign pick = stim[2+:QueueSelW];
  assign queue_legal = int'(pick) < NumQueues;
  assign accept_queue = QueueIdW'(queue_legal ? pick : '0);
  assign kind = stim[4+:2];
  assign decode_slot = stim[6+:JobSlotW];
  assign encode_slot = stim[9+:EncSlotW];
  assign flush_try = stim[1] && stim[10];

  always_comb begin
    room = queue_legal && (owed[accept_queue] < seq_t'(CqSlots));
    if (!flush_try) begin
      room = room && (normal_owed_q[accept_queue] == owed[accept_queue]);
      case (kind)
        2'd0: room = room && !decode_owed_q[decode_slot];
        2'd1: room = room && !encode_owed_q[encode_slot];
        default: room = room && error_room[accept_queue];
      endcase
    end
  end

  assign accept_valid = stim[0] && room;
  assign accept_flush = flush_try;
  assign accept_sq_index = sq_slot_q[accept_queue];

  always_comb begin
    accept_entry = '0;
    case (kind)
      2'd0: begin
        accept_entry.kind  = ENTRY_DECODE;
        accept_entry.index = decode_slot;
      end
      2'd1: begin
        accept_entry.kind  = ENTRY_ENCODE;
        accept_entry.index = JobSlotW'(encode_slot);
      end
      default: accept_entry.kind = ENTRY_ERROR;
    endcase
    accept_error = '0;
    accept_error.fetch_error = stim[11];
    accept_error.tag = 16'(accept_seq_q[accept_queue]);
    accept_error.sq_index = accept_sq_index;
  end

  logic accept_normal;
  logic accept_decode;
  logic accept_encode;

  assign accept_normal = accept_valid && !accept_flush;
  assign accept_decode = accept_normal && kind == 2'd0;
  assign accept_encode = accept_normal && kind == 2'd1;

  // Completions ready at random, only for slots that owe one
  assign decode_ready = decode_owed_q & stim[12+:JobSlots];
  assign encode_ready = encode_owed_q & stim[20+:EncSlots];
  assign cpl_ready = stim[22] || stim[23];

  always_comb begin
    decode_read_cpl = '0;
    decode_read_cpl.tag = 16'(decode_seq_q[decode_read_slot]);
    decode_read_cpl.sq_index = 16'(decode_sq_q[decode_read_slot]);
    decode_read_cpl.iterations = stim[24+:IterW];
    encode_read_cpl = '0;
    encode_read_cpl.status = stim[28] ? CPL_ABORTED : CPL_OK;
    encode_read_cpl.encode = 1'b1;
    encode_read_cpl.tag = 16'(encode_seq_q[encode_read_slot]);
    encode_read_cpl.sq_index = 16'(encode_sq_q[encode_read_slot]);
  end

  assign decode_read_code = code_e'(stim[34]);
  assign encode_read_code = code_e'(stim[35]);

  // A ring is resized only while its queue owes nothing, and restarts at slot 0
  logic [QueueSelW-1:0] resize_pick;
  logic [          3:0] resize_log2;
  logic                 cpl_take;

  assign resize_pick = stim[30+:QueueSelW];
  assign resize_log2 = 4'(stim[32+:2]);
  assign cpl_take = cpl_valid && cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seq_q  <= '0;
      cpl_seq_q     <= '0;
      normal_owed_q <= '0;
      sq_slot_q     <= '0;
      cpl_slot_q    <= '0;
      size_log2_q   <= '0;
    end else begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        logic accepted;
        logic taken;
        accepted = accept_valid && accept_queue == QueueIdW'(queue);
        taken = cpl_take && cpl_queue == QueueIdW'(queue);

        if (accepted) begin
          accept_seq_q[queue] <= accept_seq_q[queue] + 1'b1;
          sq_slot_q[queue] <= (sq_slot_q[queue] + 1'b1) & slot_mask[queue];
        end
        if (taken) begin
          cpl_seq_q[queue]  <= cpl_seq_q[queue] + 1'b1;
          cpl_slot_q[queue] <= (cpl_slot_q[queue] + 1'b1) & slot_mask[queue];
        end
        if ((accepted && !accept_flush) != (taken && cpl.status != CPL_FLUSHED)) begin
          normal_owed_q[queue] <= (accepted && !accept_flush) ? normal_owed_q[queue] + 1'b1 :
              normal_owed_q[queue] - 1'b1;
        end

        if (stim[29] && int'(resize_pick) == queue && owed[queue] == '0 && !accepted &&
            resize_log2 <= 4'(MaxSizeLog2)) begin
          size_log2_q[queue] <= resize_log2;
          sq_slot_q[queue]   <= '0;
          cpl_slot_q[queue]  <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_owed_q <= '0;
      encode_owed_q <= '0;
    end else begin
      for (int slot = 0; slot < JobSlots; slot++) begin
        if (accept_decode && decode_slot == JobSlotW'(slot)) begin
          decode_owed_q[slot] <= 1'b1;
        end else if (decode_taken && decode_read_slot == JobSlotW'(slot)) begin
          decode_owed_q[slot] <= 1'b0;
        end
      end
      for (int slot = 0; slot < EncSlots; slot++) begin
        if (accept_encode && encode_slot == EncSlotW'(slot)) begin
          encode_owed_q[slot] <= 1'b1;
        end else if (encode_taken && encode_read_slot == EncSlotW'(slot)) begin
          encode_owed_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_decode) begin
      decode_seq_q[decode_slot]   <= accept_seq_q[accept_queue];
      decode_sq_q[decode_slot]    <= accept_sq_index;
      decode_queue_q[decode_slot] <= accept_queue;
    end
    if (accept_encode) begin
      encode_seq_q[encode_slot]   <= accept_seq_q[accept_queue];
      encode_sq_q[encode_slot]    <= accept_sq_index;
      encode_queue_q[encode_slot] <= accept_queue;
    end
  end

  // Expected record: the oldest owed one of its queue, FLUSHED after every accepted job
  logic  queue_known;
  seq_t  expected_owed;
  seq_t  expected_normal;
  seq_t  expected_seq;
  slot_t expected_slot;
  logic  cpl_flushed;
  logic  order_ok;
  logic  flushed_ok;
  logic  taken_ok;
  logic  empty_ok;

  always_comb begin
    queue_known = 1'b0;
    expected_owed = '0;
    expected_normal = '0;
    expected_seq = '0;
    expected_slot = '0;
    for (int queue = 0; queue < NumQueues; queue++) begin
      if (cpl_queue == QueueIdW'(queue)) begin
        queue_known = 1'b1;
        expected_owed = owed[queue];
        expected_normal = normal_owed_q[queue];
        expected_seq = cpl_seq_q[queue];
        expected_slot = cpl_slot_q[queue];
      end
    end
  end

  assign cpl_flushed = (cpl.status == CPL_FLUSHED);
  assign order_ok = queue_known && expected_owed != '0 &&
      cpl.sq_index == 16'(expected_slot) && cpl_flushed == (expected_normal == '0) &&
      (cpl_flushed || cpl.tag == 16'(expected_seq));
  assign flushed_ok = !cpl_flushed ||
      (cpl.tag == '0 && cpl.k == '0 && cpl.reason == '0 && cpl.iterations == '0 &&
       !cpl.harq_partial && !cpl.encode && !cpl.crc_checked && !cpl.crc_pass);
  assign taken_ok = (!decode_taken || decode_owed_q[decode_read_slot]) &&
      (!encode_taken || encode_owed_q[encode_read_slot]);
  assign empty_ok = retire_empty == (owed == '0);

  // Previous cycle, for the hold check
  logic held_q;
  cpl_t held_cpl_q;
  logic [QueueIdW-1:0] held_queue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= cpl_valid && !cpl_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_cpl_q   <= cpl;
    held_queue_q <= cpl_queue;
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  // Helper invariants, so that k-induction closes. Every owed record of a
  // queue is, oldest first: the completion register, the order FIFO entries,
  // then the FLUSHED count. Entry i of the order FIFO is therefore the record
  // with sequence number base + i and ring slot base slot + i.
  localparam int unsigned OrderPtrW = $clog2(OrderDepth);
  localparam int unsigned WideW = 16;

  // Order FIFO index past its end, without a divider for the solver
  function automatic logic [OrderPtrW-1:0] wrap(logic [4:0] index);
    return OrderPtrW'((index >= 5'(OrderDepth)) ? index - 5'(OrderDepth) : index);
  endfunction

  logic [NumQueues-1:0] shape_ok;
  logic [NumQueues-1:0] count_ok;
  logic [NumQueues-1:0] entries_ok;
  logic [NumQueues-1:0] flush_ok;
  logic [NumQueues-1:0] ring_ok;

  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_helper
    logic [OrderPtrW-1:0] order_rd;
    logic [OrderPtrW-1:0] order_wr;
    logic [$clog2(OrderDepth+1)-1:0] order_count;
    logic error_rd;
    logic error_wr;
    logic [1:0] error_count;
    logic [RingIdxW-1:0] flushes;
    slot_t flush_slot;
    logic in_register;
    logic in_register_normal;
    seq_t base_seq;
    slot_t base_slot;

    assign order_rd = u_retire.g_queue[queue].u_order.rd_ptr_q;
    assign order_wr = u_retire.g_queue[queue].u_order.wr_ptr_q;
    assign order_count = u_retire.g_queue[queue].u_order.count_q;
    assign error_rd = u_retire.g_queue[queue].u_error.rd_ptr_q;
    assign error_wr = u_retire.g_queue[queue].u_error.wr_ptr_q;
    assign error_count = u_retire.g_queue[queue].u_error.count_q;
    assign flushes = u_retire.flush_count_q[queue];
    assign flush_slot = u_retire.flush_index_q[queue];
    assign in_register = cpl_valid && cpl_queue == QueueIdW'(queue);
    assign in_register_normal = in_register && cpl.status != CPL_FLUSHED;
    assign base_seq = cpl_seq_q[queue] + seq_t'(in_register);
    assign base_slot = (cpl_slot_q[queue] + slot_t'(in_register)) & slot_mask[queue];

    assign shape_ok[queue] = order_count <= OrderDepth && order_rd < OrderDepth &&
        order_wr == wrap(5'(order_rd) + 5'(order_count)) &&
        error_count <= 2'd2 && error_wr == (error_rd ^ error_count[0]);

    assign count_ok[queue] =
        WideW'(owed[queue]) == WideW'(in_register) + WideW'(order_count) + WideW'(flushes) &&
        WideW'(normal_owed_q[queue]) == WideW'(in_register_normal) + WideW'(order_count) &&
        owed[queue] <= seq_t'(CqSlots);

    assign flush_ok[queue] = flushes == '0 ||
        flush_slot == ((base_slot + slot_t'(order_count)) & slot_mask[queue]);

    assign ring_ok[queue] = size_log2_q[queue] <= 4'(MaxSizeLog2) &&
        (cpl_slot_q[queue] & ~slot_mask[queue]) == '0 &&
        sq_slot_q[queue] == ((cpl_slot_q[queue] + slot_t'(owed[queue])) & slot_mask[queue]);

    always_comb begin
      order_entry_t entry;
      ctx_error_t error;
      seq_t seq;
      slot_t slot;
      logic [1:0] errors_before;
      entries_ok[queue] = 1'b1;
      errors_before = '0;
      for (int position = 0; position < OrderDepth; position++) begin
        if (position < int'(order_count)) begin
          entry = u_retire.g_queue[queue].u_order.entries_q[wrap(5'(order_rd) + 5'(position))];
          error = u_retire.g_queue[queue].u_error.entries_q[error_rd ^ errors_before[0]];
          seq = base_seq + seq_t'(position);
          slot = (base_slot + slot_t'(position)) & slot_mask[queue];
          case (entry.kind)
            ENTRY_DECODE: begin
              entries_ok[queue] = entries_ok[queue] && decode_owed_q[entry.index] &&
                  decode_queue_q[entry.index] == QueueIdW'(queue) &&
                  decode_seq_q[entry.index] == seq && decode_sq_q[entry.index] == slot;
            end
            ENTRY_ENCODE: begin
              entries_ok[queue] = entries_ok[queue] && entry.index < JobSlotW'(EncSlots) &&
                  encode_owed_q[EncSlotW'(entry.index)] &&
                  encode_queue_q[EncSlotW'(entry.index)] == QueueIdW'(queue) &&
                  encode_seq_q[EncSlotW'(entry.index)] == seq &&
                  encode_sq_q[EncSlotW'(entry.index)] == slot;
            end
            ENTRY_ERROR: begin
              entries_ok[queue] = entries_ok[queue] && errors_before < error_count &&
                  error.tag == 16'(seq) && error.sq_index == slot;
              errors_before = errors_before + 1'b1;
            end
            default: entries_ok[queue] = 1'b0;
          endcase
        end
      end
      entries_ok[queue] = entries_ok[queue] && errors_before == error_count;
    end
  end

  h_priority :
  assert property (@(posedge clk) !rst_n || int'(u_retire.priority_q) < NumQueues);
  h_shape :
  assert property (@(posedge clk) !rst_n || shape_ok == '1);
  h_count :
  assert property (@(posedge clk) !rst_n || count_ok == '1);
  h_entries :
  assert property (@(posedge clk) !rst_n || entries_ok == '1);
  h_flush :
  assert property (@(posedge clk) !rst_n || flush_ok == '1);
  h_ring :
  assert property (@(posedge clk) !rst_n || ring_ok == '1);

  a_order :
  assert property (@(posedge clk) !rst_n || !cpl_valid || order_ok);
  a_flushed_fields :
  assert property (@(posedge clk) !rst_n || !cpl_valid || flushed_ok);
  a_code_without_job :
  assert property (@(posedge clk) !rst_n || !cpl_valid || cpl_code == CODE_LTE ||
      !(cpl.status inside {CPL_FLUSHED, CPL_INVALID, CPL_FETCH_ERR}));
  a_taken :
  assert property (@(posedge clk) !rst_n || taken_ok);
  a_empty :
  assert property (@(posedge clk) !rst_n || empty_ok);
  a_hold :
  assert property (@(posedge clk) !rst_n || !held_q ||
      (cpl_valid && cpl == held_cpl_q && cpl_queue == held_queue_q));
`else
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> order_ok);
  a_flushed_fields :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> flushed_ok);
  a_code_without_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (cpl.status inside {CPL_FLUSHED, CPL_INVALID, CPL_FETCH_ERR}) |->
      cpl_code == CODE_LTE);
  a_taken :
  assert property (@(posedge clk) disable iff (!rst_n) taken_ok);
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_ok);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl
  ) && $stable(
      cpl_queue
  ));
`endif

endmodule
