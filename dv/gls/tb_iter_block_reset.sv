// Reset and X check of a mct_iter_block netlist (context 0) in Icarus
`timescale 1ns / 10ps
module tb_iter_block_reset;

  parameter int NumSiso = 16;
  localparam int CfgW = 460;
  localparam int JobSlots = 8;
  localparam int IssueW = 21;
  localparam int JobW = 114;
  localparam int StatusW = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic commit = 1'b0;
  logic [CfgW-1:0] commit_cfg = '0;
  logic commit_buffer = 1'b0;
  logic [JobSlots-1:0] abort_seen = '0;
  logic [NumSiso-1:0] global_fence_mask = '0;
  logic pipe_idle = 1'b1;
  logic post_grant = 1'b0;
  logic [1:0] hold = '0;
  logic verdict_valid = 1'b0;
  logic verdict_crc_pass = 1'b0;
  logic verdict_stable = 1'b0;

  wire [NumSiso-1:0] fence_mask;
  wire [CfgW-1:0] cfg;
  wire started;
  wire half;
  wire issue_valid;
  wire [IssueW-1:0] issue;
  wire agu_init;
  wire agu_forward;
  wire post_request;
  wire [JobW-1:0] post_job;
  wire retire;
  wire retire_ok;
  wire [StatusW-1:0] status;

  int errors = 0;
  int starts = 0;
  int retires = 0;

  mct_iter_block dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit           (commit),
      .commit_cfg       (commit_cfg),
      .commit_buffer    (commit_buffer),
      .abort_seen       (abort_seen),
      .global_fence_mask(global_fence_mask),
      .fence_mask       (fence_mask),
      .cfg              (cfg),
      .started          (started),
      .half             (half),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .agu_init         (agu_init),
      .agu_forward      (agu_forward),
      .pipe_idle        (pipe_idle),
      .post_request     (post_request),
      .post_job         (post_job),
      .post_grant       (post_grant),
      .hold             (hold),
      .verdict_valid    (verdict_valid),
      .verdict_crc_pass (verdict_crc_pass),
      .verdict_stable   (verdict_stable),
      .retire           (retire),
      .retire_ok        (retire_ok),
      .status           (status)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("fence_mask known", !$isunknown(fence_mask));
    check("cfg known", !$isunknown(cfg));
    check("started known", !$isunknown(started));
    check("half known", !$isunknown(half));
    check("issue_valid known", !$isunknown(issue_valid));
    check("issue known", !$isunknown(issue));
    check("agu_init known", !$isunknown(agu_init));
    check("agu_forward known", !$isunknown(agu_forward));
    check("post_request known", !$isunknown(post_request));
    check("retire known", !$isunknown(retire));
    check("retire_ok known", !$isunknown(retire_ok));
    check("status known", !$isunknown(status));
  endtask

  always @(posedge clk) begin
    if (rst_n && started === 1'b1) starts++;
    if (rst_n && retire === 1'b1) retires++;
  end

  // The active flag leads the status word
  initial begin
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle after reset", status[StatusW-1] === 1'b0 && post_request === 1'b0);

    // Commit a block on job slot 0, abort it and grant its report
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("active after the commit", status[StatusW-1] === 1'b1);
    abort_seen[0] = 1'b1;
    repeat (100) begin
      @(negedge clk);
      check_outputs();
      if (post_request === 1'b1) break;
    end
    abort_seen[0] = 1'b0;
    check("report requested after the abort", post_request === 1'b1);
    post_grant = 1'b1;
    #0.2;
    check("aborted block retires without a result", retire === 1'b1 && retire_ok === 1'b0);
    @(posedge clk);
    #0.2;
    post_grant = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_outputs();
    end
    check("one start", starts == 1);
    check("one retire", retires == 1);
    check("idle after the report", status[StatusW-1] === 1'b0 && post_request === 1'b0);

    if (errors == 0) $display("PASS gls_reset.iter_block");
    else $display("FAIL gls_reset.iter_block: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
