// Encoder table of accepted encode jobs.
// Two slots are taken, handed to the encoder and freed in acceptance order.
// A job aborted before it is offered to the encoder is passed over, and one
// aborted before the encoder takes it completes at once while the encoder
// still runs it through with its abort bit set.
module mct_desc_ctx_enc
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
#(
    parameter int unsigned NumQueues = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                              accept_valid,
    input  logic      [    QueueIdW-1:0]      accept_queue,
    input  logic      [   RingSlotW-1:0]      accept_sq_index,
    input  ctx_desc_t                         accept_desc,
    output logic      [    EncSlotW-1:0]      accept_slot,
    input  logic      [   NumQueues-1:0]      regs_ctx_abort,
    input  logic      [SubblockCols-1:0][4:0] regs_ctx_colperm,
    output logic                              enc_room,
    output logic                              enc_empty,

    output logic                       ctx_enc_job_valid,
    input  logic                       enc_ctx_job_ready,
    output enc_job_t                   ctx_enc_job,
    output logic        [EncSlots-1:0] ctx_enc_abort,
    input  logic                       enc_ctx_done_valid,
    input  enc_result_t                enc_ctx_done,

    output logic  [EncSlots-1:0] cpl_ready,
    input  logic  [EncSlotW-1:0] cpl_read_slot,
    output cpl_t                 cpl_read,
    output code_e                cpl_read_code,
    input  logic                 cpl_taken
);

  localparam int unsigned PtrW = EncSlotW + 1;

  typedef logic [PtrW-1:0] enc_ptr_t;

  enc_ptr_t accept_ptr_q;
  enc_ptr_t hand_ptr_q;
  enc_ptr_t free_ptr_q;

  logic [EncSlotW-1:0] hand_slot;
  logic [EncSlotW-1:0] free_slot;

  assign accept_slot = accept_ptr_q[EncSlotW-1:0];
  assign hand_slot   = hand_ptr_q[EncSlotW-1:0];
  assign free_slot   = free_ptr_q[EncSlotW-1:0];

  enc_ptr_t job_count;
  assign job_count = accept_ptr_q - free_ptr_q;
  assign enc_room  = (job_count < PtrW'(EncSlots));
  assign enc_empty = (job_count == '0);

  // Table
  ctx_desc_t                           job_desc_q    [EncSlots];
  logic        [    QueueIdW-1:0]      job_queue_q   [EncSlots];
  logic        [   RingSlotW-1:0]      job_sq_index_q[EncSlots];
  logic        [SubblockCols-1:0][4:0] job_colperm_q [EncSlots];
  enc_result_t                         job_result_q  [EncSlots];

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      job_desc_q[accept_slot] <= accept_desc;
      job_queue_q[accept_slot] <= accept_queue;
      job_sq_index_q[accept_slot] <= accept_sq_index;
      job_colperm_q[accept_slot] <= regs_ctx_colperm;
    end
    if (enc_ctx_done_valid) begin
      job_result_q[enc_ctx_done.slot] <= enc_ctx_done;
    end
  end

  // Progress of every slot
  logic [QueueMax-1:0] queue_abort;

  assign queue_abort = QueueMax'(regs_ctx_abort);

  logic [EncSlots-1:0] busy_q;
  logic [EncSlots-1:0] abort_q;
  logic [EncSlots-1:0] offered_q;
  logic [EncSlots-1:0] taken_q;
  logic [EncSlots-1:0] done_q;
  logic [EncSlots-1:0] early_q;
  logic [EncSlots-1:0] written_q;

  // Hand-over
  logic hand_waiting;
  logic hand_load;
  logic hand_skip;
  logic job_take;

  assign hand_waiting = (hand_ptr_q != accept_ptr_q) && !ctx_enc_job_valid;
  assign hand_load = hand_waiting && !abort_q[hand_slot];
  assign hand_skip = hand_waiting && abort_q[hand_slot];
  assign job_take = ctx_enc_job_valid && enc_ctx_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_enc_job_valid <= 1'b0;
      hand_ptr_q <= '0;
    end else begin
      if (hand_load) begin
        ctx_enc_job_valid <= 1'b1;
      end else if (job_take) begin
        ctx_enc_job_valid <= 1'b0;
      end
      if (job_take || hand_skip) begin
        hand_ptr_q <= hand_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hand_load) begin
      ctx_enc_job.code <= job_desc_q[hand_slot].code;
      ctx_enc_job.arp <= '{
          lane_q0: '0,
          increment_q: '0,
          increment_r: job_desc_q[hand_slot].db.increment
      };
      ctx_enc_job.n_mod7 <= job_desc_q[hand_slot].db.n_mod7;
      ctx_enc_job.y_pattern <= job_desc_q[hand_slot].y_pattern;
      ctx_enc_job.w_pattern <= job_desc_q[hand_slot].w_pattern;
      ctx_enc_job.y_period <= job_desc_q[hand_slot].y_period;
      ctx_enc_job.w_period <= job_desc_q[hand_slot].w_period;
      ctx_enc_job.y_kept <= job_desc_q[hand_slot].db.y_kept;
      ctx_enc_job.slot <= hand_slot;
      ctx_enc_job.k <= job_desc_q[hand_slot].k;
      ctx_enc_job.filler <= job_desc_q[hand_slot].filler;
      ctx_enc_job.f1 <= job_desc_q[hand_slot].f1;
      ctx_enc_job.f2 <= job_desc_q[hand_slot].f2;
      ctx_enc_job.e <= job_desc_q[hand_slot].e;
      ctx_enc_job.rv <= job_desc_q[hand_slot].rv;
      ctx_enc_job.ncb <= job_desc_q[hand_slot].ncb;
      ctx_enc_job.colperm <= job_colperm_q[hand_slot];
      ctx_enc_job.in_addr <= job_desc_q[hand_slot].in_addr;
      ctx_enc_job.out_addr <= job_desc_q[hand_slot].out_addr;
    end
  end

  // Slot flags
  logic free_take;

  assign free_take = (free_ptr_q != hand_ptr_q) && written_q[free_slot] &&
      (!offered_q[free_slot] || done_q[free_slot]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= '0;
      abort_q   <= '0;
      offered_q <= '0;
      taken_q   <= '0;
      done_q    <= '0;
      early_q   <= '0;
      written_q <= '0;
    end else begin
      for (int slot = 0; slot < EncSlots; slot++) begin
        if (busy_q[slot] && !written_q[slot] && queue_abort[job_queue_q[slot]]) begin
          abort_q[slot] <= 1'b1;
        end
        if (abort_q[slot] && !taken_q[slot]) begin
          early_q[slot] <= 1'b1;
        end
      end

      if (hand_load) begin
        offered_q[hand_slot] <= 1'b1;
      end
      if (job_take) begin
        taken_q[ctx_enc_job.slot] <= 1'b1;
      end
      if (enc_ctx_done_valid) begin
        done_q[enc_ctx_done.slot] <= 1'b1;
      end
      if (cpl_taken) begin
        written_q[cpl_read_slot] <= 1'b1;
      end

      if (free_take) begin
        busy_q[free_slot]  <= 1'b0;
        abort_q[free_slot] <= 1'b0;
      end

      if (accept_valid) begin
        busy_q[accept_slot]    <= 1'b1;
        abort_q[accept_slot]   <= queue_abort[accept_queue];
        offered_q[accept_slot] <= 1'b0;
        taken_q[accept_slot]   <= 1'b0;
        done_q[accept_slot]    <= 1'b0;
        early_q[accept_slot]   <= 1'b0;
        written_q[accept_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr_q <= '0;
      free_ptr_q   <= '0;
    end else begin
      if (accept_valid) begin
        accept_ptr_q <= accept_ptr_q + 1'b1;
      end
      if (free_take) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end
    end
  end

  assign ctx_enc_abort = abort_q;

  for (genvar slot = 0; slot < EncSlots; slot++) begin : g_ready
    assign cpl_ready[slot] = busy_q[slot] && !written_q[slot] && (early_q[slot] || done_q[slot]);
  end

  // Completion record of one slot
  always_comb begin
    cpl_read = '0;
    if (early_q[cpl_read_slot]) begin
      cpl_read.status = CPL_ABORTED;
    end else if (job_result_q[cpl_read_slot].dma_error) begin
      cpl_read.status = CPL_DMA_ERROR;
      cpl_read.reason = job_result_q[cpl_read_slot].dma_reason;
    end else if (job_result_q[cpl_read_slot].aborted) begin
      cpl_read.status = CPL_ABORTED;
    end else begin
      cpl_read.status = CPL_OK;
    end
    cpl_read.encode = 1'b1;
    cpl_read.tag = job_desc_q[cpl_read_slot].tag;
    cpl_read.sq_index = 16'(job_sq_index_q[cpl_read_slot]);
    cpl_read.k = job_desc_q[cpl_read_slot].k;
  end

  assign cpl_read_code = job_desc_q[cpl_read_slot].code;

endmodule
