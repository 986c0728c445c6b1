// Job table of accepted decode jobs and their path to the decoder.
// Slots are taken and freed in acceptance order, and setup, region
// allocation and the hand-over to rate recovery follow the same order as
// pointers. Jobs that reached rate recovery keep that order through the
// shadow slots and the decoder. Per-slot flags tell the completion side when
// a job's record is final, which can be early for an aborted job, and a slot
// is freed once its record is taken and no unit still works on the job.
// Slots can be set below JobSlots (a power of two, at least 2) to lay the
// table out at a reduced size, and the slot ports keep their full width.
module mct_desc_ctx_jobs
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
#(
    parameter int unsigned NumQueues = 8,
    parameter int unsigned Slots     = JobSlots
) (
    input logic clk,
    input logic rst_n,

    input  logic                              accept_valid,
    input  logic      [    QueueIdW-1:0]      accept_queue,
    input  logic      [   RingSlotW-1:0]      accept_sq_index,
    input  ctx_desc_t                         accept_desc,
    output logic      [    JobSlotW-1:0]      accept_slot,
    input  logic      [   NumQueues-1:0]      regs_ctx_abort,
    input  logic      [        CrcW-1:0]      regs_ctx_crc_poly1,
    input  logic      [        CrcW-1:0]      regs_ctx_crc_poly2,
    input  logic      [SubblockCols-1:0][4:0] regs_ctx_colperm,
    output logic                              jobs_room,
    output logic                              jobs_empty,

    output logic                            setup_start_valid,
    input  logic                            setup_start_ready,
    output logic       [  KW-1:0]           setup_k,
    output logic       [  KW-1:0]           setup_f1,
    output logic       [  KW-1:0]           setup_f2,
    output logic       [NcbW-1:0]           setup_ncb,
    output logic       [ RvW-1:0]           setup_rv,
    output code_e                           setup_code,
    output logic       [     3:0][DbNW-1:0] setup_increment,
    input  logic                            setup_done_valid,
    input  ctx_setup_t                      setup_result,

    output logic                      ctx_cb_alloc_valid,
    input  logic                      cb_ctx_alloc_ready,
    output logic       [ CbAddrW-1:0] ctx_cb_alloc_words,
    input  logic       [ CbAddrW-1:0] cb_ctx_alloc_base,
    output logic                      ctx_rr_job_valid,
    input  logic                      rr_ctx_job_ready,
    output rr_job_t                   ctx_rr_job,
    input  logic                      rr_ctx_done_valid,
    input  rr_result_t                rr_ctx_done,
    output logic       [JobSlots-1:0] ctx_rr_abort,

    output logic                       ctx_dec_cfg_valid,
    output dec_cfg_t                   ctx_dec_cfg,
    output logic                       ctx_dec_pending,
    input  logic                       dec_ctx_commit,
    input  logic                       dec_ctx_result_valid,
    input  dec_result_t                dec_ctx_result,
    output logic        [JobSlots-1:0] ctx_dec_abort,

    output logic  [JobSlots-1:0] cpl_ready,
    input  logic  [JobSlotW-1:0] cpl_read_slot,
    output cpl_t                 cpl_read,
    output code_e                cpl_read_code,
    input  logic                 cpl_taken
);

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned ShadowSlots = 2;

  typedef logic [PtrW-1:0] job_ptr_t;

  // Pointers in acceptance order
  job_ptr_t accept_ptr_q;
  job_ptr_t setup_ptr_q;
  job_ptr_t hand_ptr_q;
  job_ptr_t free_ptr_q;

  logic [SlotW-1:0] accept_index;
  logic [SlotW-1:0] setup_slot;
  logic [SlotW-1:0] hand_slot;
  logic [SlotW-1:0] free_slot;

  assign accept_index = accept_ptr_q[SlotW-1:0];
  assign accept_slot  = JobSlotW'(accept_index);
  assign setup_slot   = setup_ptr_q[SlotW-1:0];
  assign hand_slot    = hand_ptr_q[SlotW-1:0];
  assign free_slot    = free_ptr_q[SlotW-1:0];

  // Slot numbers coming back from other units
  logic [SlotW-1:0] taken_slot;
  logic [SlotW-1:0] rr_done_slot;
  logic [SlotW-1:0] commit_slot;
  logic [SlotW-1:0] result_slot;
  logic [SlotW-1:0] read_slot;

  assign taken_slot   = SlotW'(ctx_rr_job.slot);
  assign rr_done_slot = SlotW'(rr_ctx_done.slot);
  assign commit_slot  = SlotW'(ctx_dec_cfg.slot);
  assign result_slot  = SlotW'(dec_ctx_result.slot);
  assign read_slot    = SlotW'(cpl_read_slot);

  job_ptr_t job_count;
  assign job_count  = accept_ptr_q - free_ptr_q;
  assign jobs_room  = (job_count < PtrW'(Slots));
  assign jobs_empty = (job_count == '0);

  // Table
  ctx_desc_t                               job_desc_q    [Slots];
  logic            [    QueueIdW-1:0]      job_queue_q   [Slots];
  logic            [   RingSlotW-1:0]      job_sq_index_q[Slots];
  logic            [        CrcW-1:0]      job_poly_q    [Slots];
  logic            [SubblockCols-1:0][4:0] job_colperm_q [Slots];
  ctx_setup_t                              job_setup_q   [Slots];
  logic            [     CbAddrW-1:0]      job_cb_base_q [Slots];
  ctx_rr_report_t                          job_rr_q      [Slots];
  ctx_dec_report_t                         job_dec_q     [Slots];

  logic            [        CrcW-1:0]      accept_poly;

  always_comb begin
    case (accept_desc.crc)
      CRC_POLY1: accept_poly = regs_ctx_crc_poly1;
      CRC_POLY2: accept_poly = regs_ctx_crc_poly2;
      default:   accept_poly = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      job_desc_q[accept_index] <= accept_desc;
      job_queue_q[accept_index] <= accept_queue;
      job_sq_index_q[accept_index] <= accept_sq_index;
      job_poly_q[accept_index] <= accept_poly;
      job_colperm_q[accept_index] <= regs_ctx_colperm;
    end
  end

  // Progress of every slot
  logic [QueueMax-1:0] queue_abort;

  assign queue_abort = QueueMax'(regs_ctx_abort);

  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] abort_q;
  logic [Slots-1:0] sent_q;
  logic [Slots-1:0] taken_q;
  logic [Slots-1:0] rr_done_q;
  logic [Slots-1:0] commit_q;
  logic [Slots-1:0] result_q;
  logic [Slots-1:0] early_q;
  logic [Slots-1:0] early_rr_q;
  logic [Slots-1:0] written_q;

  // Setup, skipped for a job aborted before it starts
  logic setup_busy_q;
  logic setup_start;
  logic setup_waiting;
  logic setup_skip;

  assign setup_waiting = (setup_ptr_q != accept_ptr_q) && !setup_busy_q;
  assign setup_start_valid = setup_waiting && !abort_q[setup_slot];
  assign setup_skip = setup_waiting && abort_q[setup_slot];
  assign setup_start = setup_start_valid && setup_start_ready;
  assign setup_k = job_desc_q[setup_slot].k;
  assign setup_f1 = job_desc_q[setup_slot].f1;
  assign setup_f2 = job_desc_q[setup_slot].f2;
  assign setup_ncb = job_desc_q[setup_slot].ncb;
  assign setup_rv = job_desc_q[setup_slot].rv;
  assign setup_code = job_desc_q[setup_slot].code;
  assign setup_increment = job_desc_q[setup_slot].db.increment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_busy_q <= 1'b0;
      setup_ptr_q  <= '0;
    end else begin
      if (setup_start) begin
        setup_busy_q <= 1'b1;
      end else if (setup_done_valid) begin
        setup_busy_q <= 1'b0;
      end
      if (setup_done_valid || setup_skip) begin
        setup_ptr_q <= setup_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_done_valid) begin
      job_setup_q[setup_slot] <= setup_result;
    end
  end

  // Region allocation and hand-over to rate recovery. A job aborted before
  // it asks for a region is passed over. Once asked, the request has to
  // complete, so the job runs on to rate recovery with its abort bit set.
  logic hand_waiting;
  logic hand_skip;
  logic alloc_take;
  logic rr_take;

  assign hand_waiting = (hand_ptr_q != setup_ptr_q) && !ctx_rr_job_valid;
  assign ctx_cb_alloc_valid = hand_waiting && (sent_q[hand_slot] || !abort_q[hand_slot]);
  assign hand_skip = hand_waiting && !sent_q[hand_slot] && abort_q[hand_slot];
  assign ctx_cb_alloc_words = job_setup_q[hand_slot].cb_words;
  assign alloc_take = ctx_cb_alloc_valid && cb_ctx_alloc_ready;
  assign rr_take = ctx_rr_job_valid && rr_ctx_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_rr_job_valid <= 1'b0;
      hand_ptr_q <= '0;
    end else begin
      if (alloc_take) begin
        ctx_rr_job_valid <= 1'b1;
      end else if (rr_take) begin
        ctx_rr_job_valid <= 1'b0;
      end
      if (rr_take || hand_skip) begin
        hand_ptr_q <= hand_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) begin
      job_cb_base_q[hand_slot] <= cb_ctx_alloc_base;
      ctx_rr_job.code <= job_desc_q[hand_slot].code;
      ctx_rr_job.y_pattern <= job_desc_q[hand_slot].y_pattern;
      ctx_rr_job.w_pattern <= job_desc_q[hand_slot].w_pattern;
      ctx_rr_job.y_period <= job_desc_q[hand_slot].y_period;
      ctx_rr_job.w_period <= job_desc_q[hand_slot].w_period;
      ctx_rr_job.y_kept <= job_desc_q[hand_slot].db.y_kept;
      ctx_rr_job.slot <= JobSlotW'(hand_slot);
      ctx_rr_job.k <= job_desc_q[hand_slot].k;
      ctx_rr_job.filler <= job_desc_q[hand_slot].filler;
      ctx_rr_job.e <= job_desc_q[hand_slot].e;
      ctx_rr_job.rv <= job_desc_q[hand_slot].rv;
      ctx_rr_job.rows <= job_setup_q[hand_slot].rows;
      ctx_rr_job.ncb <= job_setup_q[hand_slot].ncb;
      ctx_rr_job.k0 <= job_setup_q[hand_slot].k0;
      ctx_rr_job.harq <= job_desc_q[hand_slot].harq;
      ctx_rr_job.colperm <= job_colperm_q[hand_slot];
      ctx_rr_job.p <= job_setup_q[hand_slot].p;
      ctx_rr_job.group_log <= job_setup_q[hand_slot].group_log;
      ctx_rr_job.m <= job_setup_q[hand_slot].m;
      ctx_rr_job.cb_base <= cb_ctx_alloc_base;
      ctx_rr_job.llr_addr <= job_desc_q[hand_slot].in_addr;
      ctx_rr_job.harq_in_addr <= job_desc_q[hand_slot].harq_in_addr;
      ctx_rr_job.harq_out_addr <= job_desc_q[hand_slot].harq_out_addr;
    end
  end

  // Rate recovery reports
  always_ff @(posedge clk) begin
    if (rr_ctx_done_valid) begin
      job_rr_q[rr_done_slot] <= '{
          aborted: rr_ctx_done.aborted,
          dma_error: rr_ctx_done.dma_error,
          dma_reason: rr_ctx_done.dma_reason,
          harq_partial: rr_ctx_done.harq_partial
      };
    end
  end

  // Jobs that went to rate recovery, in order, waiting for a shadow slot
  logic     [SlotW-1:0] sent_head;
  logic                 sent_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 sent_full;
  logic     [  SlotW:0] sent_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Shadow slots, the first one offered to the decoder
  dec_cfg_t             shadow_q       [ShadowSlots];
  logic     [      1:0] shadow_count_q;
  logic                 shadow_load;
  dec_cfg_t             shadow_next;

  assign shadow_load = !sent_empty && rr_done_q[sent_head] && (shadow_count_q < 2'(ShadowSlots));

  mct_fifo #(
      .Depth(Slots),
      .Width(SlotW)
  ) u_sent (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (rr_take),
      .push_data(taken_slot),
      .pop      (shadow_load),
      .head_data(sent_head),
      .empty    (sent_empty),
      .full     (sent_full),
      .count    (sent_count)
  );

  always_comb begin
    shadow_next.code = job_desc_q[sent_head].code;
    shadow_next.arp = job_setup_q[sent_head].arp;
    shadow_next.skip = job_rr_q[sent_head].dma_error || job_rr_q[sent_head].aborted ||
        abort_q[sent_head];
    shadow_next.slot = JobSlotW'(sent_head);
    shadow_next.k = job_desc_q[sent_head].k;
    shadow_next.p = job_setup_q[sent_head].p;
    shadow_next.group_log = job_setup_q[sent_head].group_log;
    shadow_next.m = job_setup_q[sent_head].m;
    shadow_next.windows = job_setup_q[sent_head].windows;
    shadow_next.last_window_r4 = job_setup_q[sent_head].last_window_r4;
    shadow_next.f1 = job_desc_q[sent_head].f1;
    shadow_next.f2 = job_desc_q[sent_head].f2;
    shadow_next.qpp = job_setup_q[sent_head].qpp;
    shadow_next.algo = job_desc_q[sent_head].algo;
    shadow_next.scale = job_desc_q[sent_head].scale;
    shadow_next.it_min = job_desc_q[sent_head].it_min;
    shadow_next.it_max = job_desc_q[sent_head].it_max;
    shadow_next.stop = job_desc_q[sent_head].stop;
    shadow_next.crc = job_desc_q[sent_head].crc;
    shadow_next.crc_poly = job_poly_q[sent_head];
    shadow_next.cb_base = job_cb_base_q[sent_head];
    shadow_next.out_addr = job_desc_q[sent_head].out_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + 2'(shadow_load) - 2'(dec_ctx_commit);
    end
  end

  // Slot 1 moves up on a commit, and a new entry lands behind whatever stays
  always_ff @(posedge clk) begin
    if (dec_ctx_commit) begin
      shadow_q[0] <= shadow_q[1];
    end
    if (shadow_load) begin
      if (shadow_count_q == 2'd0 || (shadow_count_q == 2'd1 && dec_ctx_commit)) begin
        shadow_q[0] <= shadow_next;
      end else begin
        shadow_q[1] <= shadow_next;
      end
    end
  end

  assign ctx_dec_cfg_valid = (shadow_count_q != '0);
  assign ctx_dec_cfg = shadow_q[0];

  // Jobs accepted and not yet offered, leaving out those passed over
  job_ptr_t uncommitted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncommitted_q <= '0;
    end else begin
      uncommitted_q <= uncommitted_q + PtrW'(accept_valid) - PtrW'(dec_ctx_commit) -
          PtrW'(hand_skip);
    end
  end

  assign ctx_dec_pending = (uncommitted_q > PtrW'(ctx_dec_cfg_valid));

  // Decoder results
  always_ff @(posedge clk) begin
    if (dec_ctx_result_valid) begin
      job_dec_q[result_slot] <= '{
          aborted: dec_ctx_result.aborted,
          iterations: dec_ctx_result.iterations,
          crc_checked: dec_ctx_result.crc_checked,
          crc_pass: dec_ctx_result.crc_pass,
          dma_error: dec_ctx_result.dma_error,
          dma_reason: dec_ctx_result.dma_reason
      };
    end
  end

  // Slot flags. An aborted job's record is final at once while no unit
  // holds it (before rate recovery takes it, or between its rate recovery
  // report and its commit), and otherwise when rate recovery or the decoder
  // reports it.
  logic free_take;

  assign free_take = (free_ptr_q != hand_ptr_q) && written_q[free_slot] &&
      (!sent_q[free_slot] || result_q[free_slot]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      abort_q    <= '0;
      sent_q     <= '0;
      taken_q    <= '0;
      rr_done_q  <= '0;
      commit_q   <= '0;
      result_q   <= '0;
      early_q    <= '0;
      early_rr_q <= '0;
      written_q  <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        logic early_now;
        early_now = abort_q[slot] && !commit_q[slot] && (!taken_q[slot] || rr_done_q[slot]);
        if (busy_q[slot] && !written_q[slot] && queue_abort[job_queue_q[slot]]) begin
          abort_q[slot] <= 1'b1;
        end
        if (early_now && !early_q[slot]) begin
          early_q[slot] <= 1'b1;
          early_rr_q[slot] <= taken_q[slot];
        end
      end

      if (ctx_cb_alloc_valid) begin
        sent_q[hand_slot] <= 1'b1;
      end
      if (rr_take) begin
        taken_q[taken_slot] <= 1'b1;
      end
      if (rr_ctx_done_valid) begin
        rr_done_q[rr_done_slot] <= 1'b1;
      end
      if (dec_ctx_commit) begin
        commit_q[commit_slot] <= 1'b1;
      end
      if (dec_ctx_result_valid) begin
        result_q[result_slot] <= 1'b1;
      end
      if (cpl_taken) begin
        written_q[read_slot] <= 1'b1;
      end

      if (free_take) begin
        busy_q[free_slot]  <= 1'b0;
        abort_q[free_slot] <= 1'b0;
      end

      // A new job clears every flag of its slot
      if (accept_valid) begin
        busy_q[accept_index]     <= 1'b1;
        abort_q[accept_index]    <= queue_abort[accept_queue];
        sent_q[accept_index]     <= 1'b0;
        taken_q[accept_index]    <= 1'b0;
        rr_done_q[accept_index]  <= 1'b0;
        commit_q[accept_index]   <= 1'b0;
        result_q[accept_index]   <= 1'b0;
        early_q[accept_index]    <= 1'b0;
        early_rr_q[accept_index] <= 1'b0;
        written_q[accept_index]  <= 1'b0;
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

  assign ctx_rr_abort  = JobSlots'(abort_q);
  assign ctx_dec_abort = JobSlots'(abort_q);

  logic [Slots-1:0] slot_ready;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_ready
    assign slot_ready[slot] = busy_q[slot] && !written_q[slot] && (early_q[slot] || result_q[slot]);
  end

  assign cpl_ready = JobSlots'(slot_ready);

  // Completion record of one slot
  ctx_dec_report_t decode_report;

  assign decode_report = job_dec_q[read_slot];

  always_comb begin
    logic rate_known;
    logic early;
    logic decoded;
    early = early_q[read_slot];
    // A job aborted before rate recovery took it moved no data, whatever rate recovery says
    rate_known = rr_done_q[read_slot] && (!early || early_rr_q[read_slot]);
    cpl_read = '0;
    decoded = 1'b0;
    if (rate_known && job_rr_q[read_slot].dma_error) begin
      cpl_read.status = CPL_DMA_ERROR;
      cpl_read.reason = job_rr_q[read_slot].dma_reason;
    end else if (early) begin
      cpl_read.status = CPL_ABORTED;
    end else if (decode_report.dma_error) begin
      cpl_read.status = CPL_DMA_ERROR;
      cpl_read.reason = decode_report.dma_reason;
      decoded = 1'b1;
    end else if (decode_report.aborted) begin
      cpl_read.status = CPL_ABORTED;
    end else begin
      cpl_read.status = CPL_OK;
      decoded = 1'b1;
    end
    // An output write error comes after the decode, so its record keeps the decode result too
    if (decoded) begin
      cpl_read.iterations = decode_report.iterations;
      cpl_read.crc_pass = decode_report.crc_pass;
      cpl_read.crc_checked = decode_report.crc_checked;
      cpl_read.early_stop = decode_report.iterations < job_desc_q[read_slot].it_max;
    end
    cpl_read.harq_partial = rate_known && job_rr_q[read_slot].harq_partial;
    cpl_read.tag = job_desc_q[read_slot].tag;
    cpl_read.sq_index = 16'(job_sq_index_q[read_slot]);
    cpl_read.k = job_desc_q[read_slot].k;
  end

  assign cpl_read_code = job_desc_q[read_slot].code;

endmodule
