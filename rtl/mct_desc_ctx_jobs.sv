// Job table of accepted decode jobs and their path to the decoder.
// Jobs move through the table strictly in acceptance order, so each stage
// is a pointer: setup, region allocation with the hand-over to rate
// recovery, the rate recovery report, the two shadow slots, the decoder
// result and retirement. A job keeps its table entry until its completion
// has been passed on.
module mct_desc_ctx_jobs
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                              accept_valid,
    input  logic      [    QueueIdW-1:0]      accept_queue,
    input  logic      [   RingSlotW-1:0]      accept_sq_index,
    input  ctx_desc_t                         accept_desc,
    input  logic      [        CrcW-1:0]      regs_ctx_crc_poly1,
    input  logic      [        CrcW-1:0]      regs_ctx_crc_poly2,
    input  logic      [SubblockCols-1:0][4:0] regs_ctx_colperm,
    output logic                              jobs_room,
    output logic                              jobs_empty,

    output logic                  setup_start_valid,
    input  logic                  setup_start_ready,
    output logic       [  KW-1:0] setup_k,
    output logic       [  KW-1:0] setup_f1,
    output logic       [  KW-1:0] setup_f2,
    output logic       [NcbW-1:0] setup_ncb,
    output logic       [ RvW-1:0] setup_rv,
    input  logic                  setup_done_valid,
    input  ctx_setup_t            setup_result,

    output logic                     ctx_cb_alloc_valid,
    input  logic                     cb_ctx_alloc_ready,
    output logic       [CbAddrW-1:0] ctx_cb_alloc_words,
    input  logic       [CbAddrW-1:0] cb_ctx_alloc_base,
    output logic                     ctx_rr_job_valid,
    input  logic                     rr_ctx_job_ready,
    output rr_job_t                  ctx_rr_job,
    input  logic                     rr_ctx_done_valid,
    input  rr_result_t               rr_ctx_done,

    output logic        ctx_dec_cfg_valid,
    output dec_cfg_t    ctx_dec_cfg,
    output logic        ctx_dec_pending,
    input  logic        dec_ctx_commit,
    input  logic        dec_ctx_result_valid,
    input  dec_result_t dec_ctx_result,

    output logic                retire_valid,
    output logic [QueueIdW-1:0] retire_queue,
    output cpl_t                retire_cpl,
    input  logic                retire_take
);

  localparam int unsigned PtrW = JobSlotW + 1;
  localparam int unsigned ShadowSlots = 2;

  typedef logic [PtrW-1:0] job_ptr_t;

  // Stage pointers, in the order a job passes them
  job_ptr_t accept_ptr_q;
  job_ptr_t setup_ptr_q;
  job_ptr_t hand_ptr_q;
  job_ptr_t rr_done_ptr_q;
  job_ptr_t shadow_ptr_q;
  job_ptr_t commit_ptr_q;
  job_ptr_t result_ptr_q;
  job_ptr_t retire_ptr_q;

  logic [JobSlotW-1:0] accept_slot;
  logic [JobSlotW-1:0] setup_slot;
  logic [JobSlotW-1:0] hand_slot;
  logic [JobSlotW-1:0] shadow_slot;
  logic [JobSlotW-1:0] retire_slot;

  assign accept_slot = accept_ptr_q[JobSlotW-1:0];
  assign setup_slot  = setup_ptr_q[JobSlotW-1:0];
  assign hand_slot   = hand_ptr_q[JobSlotW-1:0];
  assign shadow_slot = shadow_ptr_q[JobSlotW-1:0];
  assign retire_slot = retire_ptr_q[JobSlotW-1:0];

  job_ptr_t job_count;
  assign job_count  = accept_ptr_q - retire_ptr_q;
  assign jobs_room  = (job_count < PtrW'(JobSlots));
  assign jobs_empty = (job_count == '0);

  // Table
  ctx_desc_t                               job_desc_q    [JobSlots];
  logic            [    QueueIdW-1:0]      job_queue_q   [JobSlots];
  logic            [   RingSlotW-1:0]      job_sq_index_q[JobSlots];
  logic            [        CrcW-1:0]      job_poly_q    [JobSlots];
  logic            [SubblockCols-1:0][4:0] job_colperm_q [JobSlots];
  ctx_setup_t                              job_setup_q   [JobSlots];
  logic            [     CbAddrW-1:0]      job_cb_base_q [JobSlots];
  ctx_rr_report_t                          job_rr_q      [JobSlots];
  ctx_dec_report_t                         job_dec_q     [JobSlots];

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
      job_desc_q[accept_slot] <= accept_desc;
      job_queue_q[accept_slot] <= accept_queue;
      job_sq_index_q[accept_slot] <= accept_sq_index;
      job_poly_q[accept_slot] <= accept_poly;
      job_colperm_q[accept_slot] <= regs_ctx_colperm;
    end
  end

  // Setup
  logic setup_busy_q;
  logic setup_start;

  assign setup_start_valid = (setup_ptr_q != accept_ptr_q) && !setup_busy_q;
  assign setup_start = setup_start_valid && setup_start_ready;
  assign setup_k = job_desc_q[setup_slot].k;
  assign setup_f1 = job_desc_q[setup_slot].f1;
  assign setup_f2 = job_desc_q[setup_slot].f2;
  assign setup_ncb = job_desc_q[setup_slot].ncb;
  assign setup_rv = job_desc_q[setup_slot].rv;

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
      if (setup_done_valid) begin
        setup_ptr_q <= setup_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_done_valid) begin
      job_setup_q[setup_slot] <= setup_result;
    end
  end

  // Region allocation and hand-over to rate recovery
  logic alloc_take;
  logic rr_take;

  assign ctx_cb_alloc_valid = (hand_ptr_q != setup_ptr_q) && !ctx_rr_job_valid;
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
      if (rr_take) begin
        hand_ptr_q <= hand_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) begin
      job_cb_base_q[hand_slot] <= cb_ctx_alloc_base;
      ctx_rr_job.slot <= hand_slot;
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
      ctx_rr_job.m <= job_setup_q[hand_slot].m;
      ctx_rr_job.cb_base <= cb_ctx_alloc_base;
      ctx_rr_job.llr_addr <= job_desc_q[hand_slot].in_addr;
      ctx_rr_job.harq_in_addr <= job_desc_q[hand_slot].harq_in_addr;
      ctx_rr_job.harq_out_addr <= job_desc_q[hand_slot].harq_out_addr;
    end
  end

  // Rate recovery reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_done_ptr_q <= '0;
    end else if (rr_ctx_done_valid) begin
      rr_done_ptr_q <= rr_done_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rr_ctx_done_valid) begin
      job_rr_q[rr_ctx_done.slot] <= '{
          dma_error: rr_ctx_done.dma_error,
          dma_reason: rr_ctx_done.dma_reason,
          harq_partial: rr_ctx_done.harq_partial
      };
    end
  end

  // Shadow slots, the first one offered to the decoder
  dec_cfg_t       shadow_q       [ShadowSlots];
  logic     [1:0] shadow_count_q;
  logic           shadow_load;
  dec_cfg_t       shadow_next;

  assign shadow_load = (shadow_ptr_q != rr_done_ptr_q) && (shadow_count_q < 2'(ShadowSlots));

  always_comb begin
    shadow_next.skip = job_rr_q[shadow_slot].dma_error;
    shadow_next.slot = shadow_slot;
    shadow_next.k = job_desc_q[shadow_slot].k;
    shadow_next.p = job_setup_q[shadow_slot].p;
    shadow_next.m = job_setup_q[shadow_slot].m;
    shadow_next.windows = job_setup_q[shadow_slot].windows;
    shadow_next.last_window_r4 = job_setup_q[shadow_slot].last_window_r4;
    shadow_next.f1 = job_desc_q[shadow_slot].f1;
    shadow_next.f2 = job_desc_q[shadow_slot].f2;
    shadow_next.qpp = job_setup_q[shadow_slot].qpp;
    shadow_next.algo = job_desc_q[shadow_slot].algo;
    shadow_next.scale = job_desc_q[shadow_slot].scale;
    shadow_next.it_min = job_desc_q[shadow_slot].it_min;
    shadow_next.it_max = job_desc_q[shadow_slot].it_max;
    shadow_next.stop = job_desc_q[shadow_slot].stop;
    shadow_next.crc = job_desc_q[shadow_slot].crc;
    shadow_next.crc_poly = job_poly_q[shadow_slot];
    shadow_next.cb_base = job_cb_base_q[shadow_slot];
    shadow_next.out_addr = job_desc_q[shadow_slot].out_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_ptr_q   <= '0;
      commit_ptr_q   <= '0;
      shadow_count_q <= '0;
    end else begin
      if (shadow_load) begin
        shadow_ptr_q <= shadow_ptr_q + 1'b1;
      end
      if (dec_ctx_commit) begin
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end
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

  // Jobs accepted and not yet offered
  job_ptr_t uncommitted;
  assign uncommitted = accept_ptr_q - commit_ptr_q;
  assign ctx_dec_pending = (uncommitted > PtrW'(ctx_dec_cfg_valid));

  // Decoder results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_ptr_q <= '0;
    end else if (dec_ctx_result_valid) begin
      result_ptr_q <= result_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_ctx_result_valid) begin
      job_dec_q[dec_ctx_result.slot] <= '{
          iterations: dec_ctx_result.iterations,
          crc_checked: dec_ctx_result.crc_checked,
          crc_pass: dec_ctx_result.crc_pass,
          dma_error: dec_ctx_result.dma_error,
          dma_reason: dec_ctx_result.dma_reason
      };
    end
  end

  // Completion of the oldest job
  assign retire_valid = (retire_ptr_q != result_ptr_q);
  assign retire_queue = job_queue_q[retire_slot];

  always_comb begin
    ctx_rr_report_t  rate_report;
    ctx_dec_report_t decode_report;
    rate_report = job_rr_q[retire_slot];
    decode_report = job_dec_q[retire_slot];
    retire_cpl = '0;
    if (rate_report.dma_error) begin
      retire_cpl.status = CPL_DMA_ERROR;
      retire_cpl.reason = rate_report.dma_reason;
    end else if (decode_report.dma_error) begin
      retire_cpl.status = CPL_DMA_ERROR;
      retire_cpl.reason = decode_report.dma_reason;
    end else begin
      retire_cpl.status = CPL_OK;
      retire_cpl.reason = RSN_NONE;
    end
    retire_cpl.tag = job_desc_q[retire_slot].tag;
    retire_cpl.sq_index = 16'(job_sq_index_q[retire_slot]);
    retire_cpl.iterations = decode_report.iterations;
    retire_cpl.crc_pass = decode_report.crc_pass;
    retire_cpl.crc_checked = decode_report.crc_checked;
    retire_cpl.harq_partial = rate_report.harq_partial;
    retire_cpl.k = job_desc_q[retire_slot].k;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr_q <= '0;
      retire_ptr_q <= '0;
    end else begin
      if (accept_valid) begin
        accept_ptr_q <= accept_ptr_q + 1'b1;
      end
      if (retire_take) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
    end
  end

endmodule
