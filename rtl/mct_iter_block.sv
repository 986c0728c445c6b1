// Iteration control of the block on one context
//
// A committed block runs half-iterations back to back on its own group of
// engines, and mct_iter_seq holds the first read of each behind the last
// write of the one before. Where the stop rule must look at the decisions, or
// a fence change waits, we let the group drain first, and the verdict of a
// check job arrives while the next constituent-1 half-iteration already runs.
// An aborted block stops at its next window end, drains and is reported
// without output, and a finished block hands its final job to the shared
// post unit and frees its segments.
module mct_iter_block
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso        = SisoMax,
    parameter  int unsigned Context        = 0,
    localparam int unsigned Segments       = pack_segments(NumSiso),
    localparam int unsigned SegmentEngines = NumSiso / Segments
) (
    input logic clk,
    input logic rst_n,

    // Commit of a block onto this context
    input logic commit,
    input dec_cfg_t commit_cfg,
    input logic commit_buffer,
    input logic [JobSlots-1:0] abort_seen,

    // Fence
    input  logic [NumSiso-1:0] global_fence_mask,
    output logic [NumSiso-1:0] fence_mask,

    // Datapath
    output dec_cfg_t cfg,
    output logic started,
    output logic half,
    output logic issue_valid,
    output issue_t issue,
    output logic agu_init,
    output logic agu_forward,
    input logic pipe_idle,

    // Post unit
    output logic post_request,
    output post_job_t post_job,
    input logic post_grant,
    input logic [1:0] hold,
    input logic verdict_valid,
    input logic verdict_crc_pass,
    input logic verdict_stable,
    output logic retire,
    output logic retire_ok,

    output block_status_t status
);

  localparam int unsigned SetupCycles = 3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_DRAIN,
    ST_WAIT,
    ST_ABORT,
    ST_RETIRE
  } block_state_e;

  block_state_e state_q;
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
  logic abort_q;
  post_job_t retire_job_q;

  // Decisions of the block and of a sub-block
  function automatic logic [KW-1:0] decisions(code_e code, logic [KW-1:0] steps);
    return (code == CODE_DB) ? (steps << 1) : steps;
  endfunction

  // Engines of the group
  logic [NumSiso-1:0] group_engines;

  always_comb begin
    group_engines = '0;
    for (int segment = Context; segment < Segments; segment++) begin
      if (segment < Context + (1 << cfg_q.group_log)) begin
        group_engines[segment*SegmentEngines+:SegmentEngines] = '1;
      end
    end
  end

  // A fence that would leave the group without an engine is not taken, and the block
  // keeps the mask it has until it ends
  logic [NumSiso-1:0] fence_target;
  logic [LaneCountW-1:0] unfenced_count;
  logic fence_change;

  assign fence_target = (|(~global_fence_mask & group_engines)) ? global_fence_mask : fence_q;
  assign fence_change = |((fence_target ^ fence_q) & group_engines);

  always_comb begin
    unfenced_count = '0;
    for (int engine = 0; engine < NumSiso; engine++) begin
      if (group_engines[engine] && !fence_q[engine]) unfenced_count = unfenced_count + 1'b1;
    end
  end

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

  // Abort of the running block. A block whose stop verdict has passed is retiring.
  logic block_active;
  logic abort_now;
  logic abort_hit;
  logic abort_enter;
  logic verdict_stale;
  logic verdict_live;

  assign block_active = (state_q == ST_SETUP) || (state_q == ST_RUN) || (state_q == ST_DRAIN) ||
      (state_q == ST_WAIT);
  assign abort_now = block_active && !stop_q && abort_seen[cfg_q.slot];
  assign abort_hit = abort_q || abort_now;
  assign abort_enter = block_active && abort_hit;
  assign verdict_stale = verdict_valid && (stale_verdicts_q != '0);
  assign verdict_live = verdict_valid && (stale_verdicts_q == '0);

  // Block sequence
  logic seq_end;
  logic early_c1;
  logic drained;
  logic check_request;
  logic half_done;
  logic wait_done;
  logic abort_drained;

  assign seq_end = (state_q == ST_RUN) && seq_done;
  assign early_c1 = seq_end && half_q && !fence_change && !rule_applies &&
      (iter_q < cfg_q.it_max) && !abort_hit;
  assign drained = (state_q == ST_DRAIN) && !seq_busy && pipe_idle;
  assign check_request = drained && half_q && need_verdict && !abort_hit;
  assign half_done = drained && (!half_q || !need_verdict || post_grant) && !abort_hit;
  assign wait_done = (state_q == ST_WAIT) && !stop_q && !verdict_pending_q &&
      !hold[!hd_buffer_q] && !(fence_change && !pipe_idle) && !abort_hit;
  assign abort_drained = (state_q == ST_ABORT) && !seq_busy && pipe_idle;
  assign seq_start = ((state_q == ST_SETUP) && (setup_q == 2'(SetupCycles - 1)) && !abort_hit) ||
      (half_done && half_q && !stop_now && !stop_q) || early_c1 || wait_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      if (commit) abort_q <= 1'b0;
      else if (abort_now) abort_q <= 1'b1;
    end
  end

  // A verdict owed to an aborted block still arrives, ahead of any verdict of a later
  // block on this context because the post unit keeps order, so we count it and drop it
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

      // A new fence mask only takes effect with the group drained, so the lane map of
      // the windows still in flight never changes under them
      if (commit) fence_q <= global_fence_mask;
      else if (seq_start && pipe_idle) fence_q <= fence_target;

      if (abort_enter) begin
        state_q <= ST_ABORT;
        verdict_pending_q <= 1'b0;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (commit) begin
              state_q <= ST_SETUP;
              setup_q <= '0;
              iter_q <= IterW'(1);
              half_q <= 1'b0;
              hd_buffer_q <= commit_buffer;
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
          ST_RETIRE: if (post_grant) state_q <= ST_IDLE;
          default:   state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // Block registers, reset so that no output derived from them is unknown before the first block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (commit) begin
      cfg_q <= commit_cfg;
    end
  end

  // Jobs of this block for the post unit
  post_job_t block_job;

  assign block_job = '{
          kind: POST_FINAL,
          ctx: SegmentW'(Context),
          group_log: cfg_q.group_log,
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

  always_ff @(posedge clk) begin
    if (half_done && half_q && stop_now) begin
      retire_job_q <= block_job;
    end else if ((state_q == ST_WAIT) && stop_q && !abort_hit) begin
      retire_job_q <= block_job;
      retire_job_q.need_crc <= 1'b0;
      retire_job_q.crc_pass <= verdict_crc_q;
      retire_job_q.iterations <= iter_q - 1'b1;
    end else if (abort_drained) begin
      retire_job_q <= block_job;
      retire_job_q.kind <= POST_REPORT;
      retire_job_q.aborted <= 1'b1;
      retire_job_q.crc_checked <= 1'b0;
      retire_job_q.need_crc <= 1'b0;
      retire_job_q.iterations <= '0;
    end
  end

  always_comb begin
    post_job = retire_job_q;
    if (check_request) begin
      post_job = block_job;
      post_job.kind = POST_CHECK;
      post_job.compare = compare_now;
    end
  end

  assign post_request = check_request || (state_q == ST_RETIRE);
  assign retire = (state_q == ST_RETIRE) && post_grant;
  assign retire_ok = retire && !retire_job_q.aborted;

  // Datapath controls
  assign cfg = cfg_q;
  assign fence_mask = fence_q;
  assign half = half_q;
  assign started = (state_q == ST_SETUP) && (setup_q == '0);

  assign status = '{
          active: (state_q != ST_IDLE),
          running: block_active,
          seq_busy: seq_busy,
          half: half_q,
          buffer: hd_buffer_q,
          stop: stop_q,
          aborting: abort_q,
          verdict_pending: verdict_pending_q,
          stale_verdicts: stale_verdicts_q,
          wait_done: wait_done,
          iterations: iter_q
      };

endmodule
