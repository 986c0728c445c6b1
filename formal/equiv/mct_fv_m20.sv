// Miter of one block controller against mutant M20 (reset value of stop_q made 1)
module mct_fv_m20
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter int unsigned NumSiso = 4,
    parameter int unsigned Context = 0
) (
    input logic clk,
    input logic rst_n,

    input logic commit,
    input dec_cfg_t commit_cfg,
    input logic commit_buffer,
    input logic [JobSlots-1:0] abort_seen,
    input logic [NumSiso-1:0] global_fence_mask,
    input logic pipe_idle,
    input logic post_grant,
    input logic [1:0] hold,
    input logic verdict_valid,
    input logic verdict_crc_pass,
    input logic verdict_stable
);

  typedef struct packed {
    logic [NumSiso-1:0] fence_mask;
    dec_cfg_t cfg;
    logic started;
    logic half;
    logic issue_valid;
    logic agu_init;
    logic agu_forward;
    logic post_request;
    logic retire;
    logic retire_ok;
  } side_t;

  side_t gold;
  side_t gate;
  issue_t gold_issue;
  issue_t gate_issue;
  post_job_t gold_job;
  post_job_t gate_job;
  block_status_t gold_status;
  block_status_t gate_status;

  mct_iter_block #(
      .NumSiso(NumSiso),
      .Context(Context)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit           (commit),
      .commit_cfg       (commit_cfg),
      .commit_buffer    (commit_buffer),
      .abort_seen       (abort_seen),
      .global_fence_mask(global_fence_mask),
      .fence_mask       (gold.fence_mask),
      .cfg              (gold.cfg),
      .started          (gold.started),
      .half             (gold.half),
      .issue_valid      (gold.issue_valid),
      .issue            (gold_issue),
      .agu_init         (gold.agu_init),
      .agu_forward      (gold.agu_forward),
      .pipe_idle        (pipe_idle),
      .post_request     (gold.post_request),
      .post_job         (gold_job),
      .post_grant       (post_grant),
      .hold             (hold),
      .verdict_valid    (verdict_valid),
      .verdict_crc_pass (verdict_crc_pass),
      .verdict_stable   (verdict_stable),
      .retire           (gold.retire),
      .retire_ok        (gold.retire_ok),
      .status           (gold_status)
  );

  mct_iter_block_gate #(
      .NumSiso(NumSiso),
      .Context(Context)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit           (commit),
      .commit_cfg       (commit_cfg),
      .commit_buffer    (commit_buffer),
      .abort_seen       (abort_seen),
      .global_fence_mask(global_fence_mask),
      .fence_mask       (gate.fence_mask),
      .cfg              (gate.cfg),
      .started          (gate.started),
      .half             (gate.half),
      .issue_valid      (gate.issue_valid),
      .issue            (gate_issue),
      .agu_init         (gate.agu_init),
      .agu_forward      (gate.agu_forward),
      .pipe_idle        (pipe_idle),
      .post_request     (gate.post_request),
      .post_job         (gate_job),
      .post_grant       (post_grant),
      .hold             (hold),
      .verdict_valid    (verdict_valid),
      .verdict_crc_pass (verdict_crc_pass),
      .verdict_stable   (verdict_stable),
      .retire           (gate.retire),
      .retire_ok        (gate.retire_ok),
      .status           (gate_status)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !rst_n);

  // Outputs as iteration control and the decoder read them. The decoder registers issue
  // only with issue_valid, iteration control takes post_job only with a grant, and
  // status.stop is read only by the checker, and only for a running block.
  block_status_t gold_status_read;
  block_status_t gate_status_read;
  logic outputs_ok;
  logic issue_ok;
  logic job_ok;
  logic status_ok;

  always_comb begin
    gold_status_read = gold_status;
    gate_status_read = gate_status;
    if (!gold_status.running) begin
      gold_status_read.stop = 1'b0;
      gate_status_read.stop = 1'b0;
    end
  end

  assign outputs_ok = (gold == gate);
  assign issue_ok = !gold.issue_valid || (gold_issue == gate_issue);
  assign job_ok = !gold.post_request || (gold_job == gate_job);
  assign status_ok = (gold_status_read == gate_status_read);

  // Induction invariants. Every register matches but stop_q, which may differ only
  // while the block and its sequencer are idle, with the product's stop_q clear. The
  // final job has no reset and matches once the block retires.
  localparam logic [2:0] BlockIdle = 3'd0;
  localparam logic [2:0] BlockRetire = 3'd6;
  localparam logic [1:0] SeqIdle = 2'd0;

  logic block_ok;
  logic sequencer_ok;
  logic stop_ok;
  logic retire_job_ok;

  assign block_ok = (u_gold.state_q == u_gate.state_q) && (u_gold.cfg_q == u_gate.cfg_q) &&
      (u_gold.fence_q == u_gate.fence_q) && (u_gold.setup_q == u_gate.setup_q) &&
      (u_gold.iter_q == u_gate.iter_q) && (u_gold.half_q == u_gate.half_q) &&
      (u_gold.hd_buffer_q == u_gate.hd_buffer_q) &&
      (u_gold.verdict_pending_q == u_gate.verdict_pending_q) &&
      (u_gold.verdict_crc_q == u_gate.verdict_crc_q) &&
      (u_gold.stale_verdicts_q == u_gate.stale_verdicts_q) &&
      (u_gold.abort_q == u_gate.abort_q);
  assign sequencer_ok = (u_gold.u_seq.state_q == u_gate.u_seq.state_q) &&
      (u_gold.u_seq.pass_base_q == u_gate.u_seq.pass_base_q) &&
      (u_gold.u_seq.window_q == u_gate.u_seq.window_q) &&
      (u_gold.u_seq.step_q == u_gate.u_seq.step_q) &&
      (u_gold.u_seq.gap_q == u_gate.u_seq.gap_q) &&
      (u_gold.u_seq.done_q == u_gate.u_seq.done_q);
  assign stop_ok = (u_gold.stop_q == u_gate.stop_q) ||
      ((u_gold.state_q == BlockIdle) && (u_gold.u_seq.state_q == SeqIdle) && !u_gold.stop_q);
  assign retire_job_ok = (u_gold.state_q != BlockRetire) ||
      (u_gold.retire_job_q == u_gate.retire_job_q);

  always_comb begin
    if (!init_q && rst_n) begin
      assert (outputs_ok);
      assert (issue_ok);
      assert (job_ok);
      assert (status_ok);
      assert (block_ok);
      assert (sequencer_ok);
      assert (stop_ok);
      assert (retire_job_ok);
    end
  end

endmodule
