// Iteration control of the decoder core
//
// A committed block runs half-iterations back to back, and mct_iter_seq holds
// the first read of each behind the last write of the one before. Where the
// stop rule must look at the decisions, or a fence change waits, we let the
// array drain first. One read of the decisions gives both the CRC and the
// stability verdict while the next constituent-1 half-iteration already runs,
// and a verdict that stops the block discards that half. A finished block
// is posted with its context, so its output overlaps the next block. An
// aborted block stops at its next window end, drains, and is reported without
// output, and a shadow config committed with its abort bit set is reported at
// once like a skipped block. A duo-binary block runs in couples, one a
// radix-4 step, and its 2N decisions go to the CRC and output unit as the
// decisions of a block of 2N steps with sub-blocks of 2M.
module mct_iter_ctrl
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso  = SisoMax,
    parameter  int unsigned AxiDataW = 256,
    localparam int unsigned Groups   = ChunkRows / NumSiso,
    localparam int unsigned GroupW   = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned HdWordW  = $clog2(hd_words(NumSiso))
) (
    input logic clk,
    input logic rst_n,

    // Context unit
    input logic ctx_dec_cfg_valid,
    input dec_cfg_t ctx_dec_cfg,
    input logic ctx_dec_pending,
    input logic [JobSlots-1:0] ctx_dec_abort,
    output logic dec_ctx_commit,
    output logic dec_ctx_result_valid,
    output dec_result_t dec_ctx_result,

    // Code block buffer region
    output logic dec_cb_release_valid,
    output logic [CbAddrW-1:0] dec_cb_release_words,

    // Output write client
    output logic dec_dma_out_req_valid,
    input logic dma_dec_out_req_ready,
    output logic [AddrW-1:0] dec_dma_out_req_addr,
    output logic [DmaBeatsW-1:0] dec_dma_out_req_beats,
    output logic dec_dma_out_valid,
    input logic dma_dec_out_ready,
    output logic [AxiDataW-1:0] dec_dma_out_data,
    output logic [AxiDataW/8-1:0] dec_dma_out_strb,
    output logic dec_dma_out_last,
    input logic dma_dec_out_rsp_valid,
    input logic [1:0] dma_dec_out_rsp_resp,

    // Fence and performance
    input logic [NumSiso-1:0] regs_dec_fence_mask,
    output logic [NumSiso-1:0] dec_regs_fence_ack,
    output logic dec_regs_perf_busy,
    output logic dec_regs_perf_block,
    output logic dec_regs_perf_idle_ready,
    output logic dec_regs_perf_idle_not_ready,

    // Decoder datapath
    output dec_cfg_t cfg,
    output logic [NumSiso-1:0] fence_mask,
    input logic [LaneCountW-1:0] unfenced_count,
    input logic [NumSiso-1:0] engine_idle,
    output logic tail_valid,
    output logic half,
    output logic issue_valid,
    output issue_t issue,
    output logic agu_init,
    output logic agu_forward,
    input logic pipe_idle,

    // Hard decisions from the write network
    input logic [1:0][NumSiso-1:0] hd_wr_en,
    input logic [1:0][NumSiso-1:0] hd_wr_bit,
    input logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word,
    input logic [1:0][GroupW-1:0] hd_wr_group
);

  localparam int unsigned SegmentBits = $clog2(NumSiso / pack_segments(NumSiso));
  localparam int unsigned SetupCycles = 3;
  localparam int unsigned StaleW = $clog2(PostDepth + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_DRAIN,
    ST_WAIT,
    ST_ABORT,
    ST_RETIRE
  } ctrl_state_e;

  ctrl_state_e state_q;
  dec_cfg_t cfg_q;
  logic [NumSiso-1:0] fence_q;
  logic [1:0] setup_q;
  logic [IterW-1:0] iter_q;
  logic half_q;
  logic hd_buffer_q;
  logic verdict_pending_q;
  logic verdict_crc_q;
  logic [StaleW-1:0] stale_verdicts_q;
  logic stop_q;
  logic [JobSlots-1:0] abort_in_q;
  logic abort_q;
  logic [CbAddrW-1:0] region_words_q;
  logic release_q;
  post_job_t retire_job_q;

  // Region size (floor((rows - 1)/G) + 1)·P of a block on G = (S/Q) << group_log engines, with
  // M/2 rows a sub-block or M for the duo-binary code. It must match the size setup allocated.
  function automatic logic [CbAddrW-1:0] region_words(
      code_e code, logic [KW-1:0] m, logic [LaneCountW-1:0] p, logic [GroupLogW-1:0] group_log);
    logic [KW-1:0] rows;
    rows = (code == CODE_DB) ? m : (m >> 1);
    return CbAddrW'((((rows - 1'b1) >> (SegmentBits + int'(group_log))) + 1'b1) * KW'(p));
  endfunction

  // Decisions of the block and of a sub-block
  function automatic logic [KW-1:0] decisions(code_e code, logic [KW-1:0] steps);
    return (code == CODE_DB) ? (steps << 1) : steps;
  endfunction

  // Sequencer
  logic seq_start;
  logic seq_busy;
  logic seq_done;

  mct_iter_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (seq_start),
      .abort         (stop_q || abort_q),
      .cfg_p         (cfg_q.p),
      .cfg_windows   (cfg_q.windows),
      .cfg_last_r4   (cfg_q.last_window_r4),
      .unfenced_count(unfenced_count),
      .half          (half_q),
      .no_apr        ((iter_q == IterW'(1)) && !half_q),
      .zero_bnd      (iter_q == IterW'(1)),
      .issue_valid   (issue_valid),
      .issue         (issue),
      .agu_init      (agu_init),
      .agu_forward   (agu_forward),
      .busy          (seq_busy),
      .done          (seq_done)
  );

  // Hard-decision store and post unit
  logic post_push;
  post_job_t post_job;
  logic post_ready;
  logic [1:0] post_hold;
  logic verdict_valid;
  logic verdict_crc_pass;
  logic verdict_stable;
  logic store_rd_en;
  logic [HdWordW-1:0] store_rd_word;
  logic [1:0][1:0][NumSiso-1:0][Groups-1:0] store_rd_data;
  logic post_idle;

  mct_iter_hd_store #(
      .NumSiso(NumSiso)
  ) u_hd_store (
      .clk      (clk),
      .wr_buffer(hd_buffer_q),
      .wr_en    (hd_wr_en),
      .wr_bit   (hd_wr_bit),
      .wr_word  (hd_wr_word),
      .wr_group (hd_wr_group),
      .rd_en    (store_rd_en),
      .rd_word  (store_rd_word),
      .rd_data  (store_rd_data)
  );

  mct_iter_post #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_post (
      .clk                  (clk),
      .rst_n                (rst_n),
      .push                 (post_push),
      .push_job             (post_job),
      .push_ready           (post_ready),
      .hold                 (post_hold),
      .verdict_valid        (verdict_valid),
      .verdict_crc_pass     (verdict_crc_pass),
      .verdict_stable       (verdict_stable),
      .rd_en                (store_rd_en),
      .rd_word              (store_rd_word),
      .rd_data              (store_rd_data),
      .dec_dma_out_req_valid(dec_dma_out_req_valid),
      .dma_dec_out_req_ready(dma_dec_out_req_ready),
      .dec_dma_out_req_addr (dec_dma_out_req_addr),
      .dec_dma_out_req_beats(dec_dma_out_req_beats),
      .dec_dma_out_valid    (dec_dma_out_valid),
      .dma_dec_out_ready    (dma_dec_out_ready),
      .dec_dma_out_data     (dec_dma_out_data),
      .dec_dma_out_strb     (dec_dma_out_strb),
      .dec_dma_out_last     (dec_dma_out_last),
      .dma_dec_out_rsp_valid(dma_dec_out_rsp_valid),
      .dma_dec_out_rsp_resp (dma_dec_out_rsp_resp),
      .result_valid         (dec_ctx_result_valid),
      .result               (dec_ctx_result),
      .idle                 (post_idle)
  );

  // Stop rule after constituent 2 of iteration iter_q. Stability needs the
  // decisions of the iteration before, so the first iteration runs no compare.
  logic crc_usable;
  logic crc_rule;
  logic compare_now;
  logic rule_applies;
  logic stop_now;
  logic need_verdict;
  logic verdict_stop;

  assign crc_usable = (cfg_q.crc == CRC_POLY1) || (cfg_q.crc == CRC_POLY2);
  assign crc_rule = crc_usable && ((cfg_q.stop == STOP_CRC) || (cfg_q.stop == STOP_EITHER));
  assign compare_now = (iter_q >= IterW'(2)) &&
      ((cfg_q.stop == STOP_STABLE) || (cfg_q.stop == STOP_EITHER));
  assign rule_applies = (iter_q >= cfg_q.it_min) && (cfg_q.stop != STOP_NONE);
  assign stop_now = (iter_q >= cfg_q.it_max);
  assign need_verdict = !stop_now && rule_applies && (crc_rule || compare_now);
  assign verdict_stop = (crc_rule && verdict_crc_pass) || verdict_stable;

  // Abort of the active block, or of a shadow config at its commit. The bits are
  // registered at the input, and a block whose stop verdict has passed is retiring.
  logic block_active;
  logic abort_now;
  logic abort_hit;
  logic shadow_abort;
  logic report_now;
  logic verdict_stale;
  logic verdict_live;
  logic abort_enter;

  assign block_active = (state_q == ST_SETUP) || (state_q == ST_RUN) || (state_q == ST_DRAIN) ||
      (state_q == ST_WAIT);
  assign abort_now = block_active && !stop_q && abort_in_q[cfg_q.slot];
  assign abort_hit = abort_q || abort_now;
  assign abort_enter = block_active && abort_hit;
  assign shadow_abort = abort_in_q[ctx_dec_cfg.slot];
  assign verdict_stale = verdict_valid && (stale_verdicts_q != '0);
  assign verdict_live = verdict_valid && (stale_verdicts_q == '0);

  // Block sequence
  logic commit;
  logic fence_change;
  logic seq_end;
  logic early_c1;
  logic drained;
  logic half_done;
  logic wait_done;
  logic abort_drained;

  assign commit = (state_q == ST_IDLE) && ctx_dec_cfg_valid && post_ready;
  assign report_now = commit && (ctx_dec_cfg.skip || shadow_abort);
  assign fence_change = (regs_dec_fence_mask != fence_q);
  assign seq_end = (state_q == ST_RUN) && seq_done;
  assign early_c1 = seq_end && half_q && !fence_change && !rule_applies &&
      (iter_q < cfg_q.it_max) && !abort_hit;
  assign drained = (state_q == ST_DRAIN) && !seq_busy && pipe_idle;
  assign half_done = drained && (!half_q || !need_verdict || post_ready) && !abort_hit;
  assign wait_done = (state_q == ST_WAIT) && !stop_q && !verdict_pending_q &&
      !post_hold[!hd_buffer_q] && !(fence_change && !pipe_idle) && !abort_hit;
  assign abort_drained = (state_q == ST_ABORT) && !seq_busy && pipe_idle;
  assign seq_start = ((state_q == ST_SETUP) && (setup_q == 2'(SetupCycles - 1)) && !abort_hit) ||
      (half_done && half_q && !stop_now && !stop_q) || early_c1 || wait_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_in_q <= '0;
      abort_q <= 1'b0;
    end else begin
      abort_in_q <= ctx_dec_abort;
      if (commit) abort_q <= 1'b0;
      else if (abort_now) abort_q <= 1'b1;
    end
  end

  // A verdict owed to an aborted block still arrives, ahead of any verdict of a later
  // block because the post unit keeps order, so we count it and drop it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_verdicts_q <= '0;
    end else if (abort_enter && verdict_pending_q && !verdict_live && !verdict_stale) begin
      stale_verdicts_q <= stale_verdicts_q + 1'b1;
    end else if (verdict_stale && !(abort_enter && verdict_pending_q)) begin
      stale_verdicts_q <= stale_verdicts_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      fence_q <= '0;
      setup_q <= '0;
      iter_q <= '0;
      half_q <= 1'b0;
      hd_buffer_q <= 1'b0;
      verdict_pending_q <= 1'b0;
      stop_q <= 1'b0;
      verdict_crc_q <= 1'b0;
    end else begin
      if (verdict_live) begin
        verdict_pending_q <= 1'b0;
        verdict_crc_q <= verdict_crc_pass;
        if (verdict_stop) stop_q <= 1'b1;
      end

      // A new fence mask only takes effect with the array drained, so the lane map of
      // the windows still in flight never changes under them
      if (state_q == ST_IDLE || (seq_start && pipe_idle)) fence_q <= regs_dec_fence_mask;

      if (abort_enter) begin
        state_q <= ST_ABORT;
        verdict_pending_q <= 1'b0;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (commit && !report_now) begin
              state_q <= ST_SETUP;
              setup_q <= '0;
              iter_q <= IterW'(1);
              half_q <= 1'b0;
              stop_q <= 1'b0;
              verdict_pending_q <= 1'b0;
            end
          end
          ST_SETUP: begin
            setup_q <= setup_q + 1'b1;
            if (seq_start) state_q <= ST_RUN;
          end
          ST_RUN: begin
            if (early_c1) begin
              iter_q <= iter_q + 1'b1;
              half_q <= 1'b0;
            end else if (seq_end) begin
              state_q <= (half_q || stop_q) ? ST_DRAIN : ST_WAIT;
            end
          end
          ST_DRAIN: begin
            if (half_done) begin
              if (!half_q) begin
                state_q <= ST_WAIT;
              end else begin
                if (stop_now) begin
                  state_q <= ST_RETIRE;
                end else begin
                  state_q <= ST_RUN;
                  iter_q  <= iter_q + 1'b1;
                  half_q  <= 1'b0;
                  if (need_verdict) verdict_pending_q <= 1'b1;
                end
              end
            end
          end
          ST_WAIT: begin
            if (stop_q) begin
              if (pipe_idle) state_q <= ST_RETIRE;
            end else if (wait_done) begin
              state_q <= ST_RUN;
              half_q <= 1'b1;
              hd_buffer_q <= !hd_buffer_q;
            end
          end
          ST_ABORT:  if (abort_drained) state_q <= ST_RETIRE;
          ST_RETIRE: if (post_ready) state_q <= ST_IDLE;
          default:   state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // Block registers, reset so that no output derived from them is unknown before the first block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      region_words_q <= '0;
    end else if (commit) begin
      cfg_q <= ctx_dec_cfg;
      region_words_q <= region_words(
          ctx_dec_cfg.code, ctx_dec_cfg.m, ctx_dec_cfg.p, ctx_dec_cfg.group_log
      );
    end
  end

  // Final job of the retiring block
  always_ff @(posedge clk) begin
    if (half_done && half_q && stop_now) begin
      retire_job_q <= '{
          kind: POST_FINAL,
          aborted: 1'b0,
          buffer: hd_buffer_q,
          k: decisions(cfg_q.code, cfg_q.k),
          p: cfg_q.p,
          m: decisions(cfg_q.code, cfg_q.m),
          poly: cfg_q.crc_poly,
          crc_checked: crc_usable,
          need_crc: crc_usable,
          compare: 1'b0,
          crc_pass: 1'b0,
          iterations: iter_q,
          slot: cfg_q.slot,
          out_addr: cfg_q.out_addr
      };
    end else if ((state_q == ST_WAIT) && stop_q && !abort_hit) begin
      retire_job_q <= '{
          kind: POST_FINAL,
          aborted: 1'b0,
          buffer: hd_buffer_q,
          k: decisions(cfg_q.code, cfg_q.k),
          p: cfg_q.p,
          m: decisions(cfg_q.code, cfg_q.m),
          poly: cfg_q.crc_poly,
          crc_checked: crc_usable,
          need_crc: 1'b0,
          compare: 1'b0,
          crc_pass: verdict_crc_q,
          iterations: iter_q - 1'b1,
          slot: cfg_q.slot,
          out_addr: cfg_q.out_addr
      };
    end else if (abort_drained) begin
      retire_job_q <= '{
          kind: POST_REPORT,
          aborted: 1'b1,
          buffer: hd_buffer_q,
          k: decisions(cfg_q.code, cfg_q.k),
          p: cfg_q.p,
          m: decisions(cfg_q.code, cfg_q.m),
          poly: cfg_q.crc_poly,
          crc_checked: 1'b0,
          need_crc: 1'b0,
          compare: 1'b0,
          crc_pass: 1'b0,
          iterations: '0,
          slot: cfg_q.slot,
          out_addr: cfg_q.out_addr
      };
    end
  end

  // Posts: skipped and aborted blocks, stop checks and retiring blocks
  always_comb begin
    post_push = 1'b0;
    post_job  = retire_job_q;
    if (report_now) begin
      post_push = 1'b1;
      post_job = '{
          kind: POST_REPORT,
          aborted: shadow_abort,
          buffer: 1'b0,
          k: decisions(ctx_dec_cfg.code, ctx_dec_cfg.k),
          p: ctx_dec_cfg.p,
          m: decisions(ctx_dec_cfg.code, ctx_dec_cfg.m),
          poly: ctx_dec_cfg.crc_poly,
          crc_checked: 1'b0,
          need_crc: 1'b0,
          compare: 1'b0,
          crc_pass: 1'b0,
          iterations: '0,
          slot: ctx_dec_cfg.slot,
          out_addr: ctx_dec_cfg.out_addr
      };
    end else if (half_done && half_q && need_verdict && post_ready) begin
      post_push = 1'b1;
      post_job = '{
          kind: POST_CHECK,
          aborted: 1'b0,
          buffer: hd_buffer_q,
          k: decisions(cfg_q.code, cfg_q.k),
          p: cfg_q.p,
          m: decisions(cfg_q.code, cfg_q.m),
          poly: cfg_q.crc_poly,
          crc_checked: crc_usable,
          need_crc: crc_usable,
          compare: compare_now,
          crc_pass: 1'b0,
          iterations: iter_q,
          slot: cfg_q.slot,
          out_addr: cfg_q.out_addr
      };
    end else if ((state_q == ST_RETIRE) && post_ready) begin
      post_push = 1'b1;
    end
  end

  // Region release once the block reads no more
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= report_now || ((state_q == ST_RETIRE) && post_ready);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cb_release_words <= '0;
    end else if (report_now) begin
      dec_cb_release_words <=
          region_words(ctx_dec_cfg.code, ctx_dec_cfg.m, ctx_dec_cfg.p, ctx_dec_cfg.group_log);
    end else if (state_q == ST_RETIRE) begin
      dec_cb_release_words <= region_words_q;
    end
  end

  assign dec_cb_release_valid = release_q;
  assign dec_ctx_commit = commit;

  // Datapath controls
  assign cfg = cfg_q;
  assign fence_mask = fence_q;
  assign half = half_q;
  assign tail_valid = (state_q == ST_SETUP) && (setup_q == '0);

  // Fence and performance
  assign dec_regs_fence_ack = fence_q & engine_idle;
  assign dec_regs_perf_busy = (state_q != ST_IDLE);
  assign dec_regs_perf_block = (state_q == ST_RETIRE) && post_ready && !retire_job_q.aborted;
  assign dec_regs_perf_idle_ready = (state_q == ST_IDLE) && ctx_dec_cfg_valid;
  assign dec_regs_perf_idle_not_ready = (state_q == ST_IDLE) && ctx_dec_pending &&
      !ctx_dec_cfg_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // The post unit drains on its own; its idle flag is kept for the checker
  logic unused_post_idle;
  assign unused_post_idle = post_idle;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
