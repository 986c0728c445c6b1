// Reset and X check of a mct_iter_seq netlist in Icarus
`timescale 1ns / 10ps
module tb_iter_seq_reset;

  localparam int LaneCountW = 5;
  localparam int WindowsW = 8;
  localparam int IssueW = 21;
  localparam int Windows = 3;
  localparam int LastR4 = 20;
  localparam int WindowR4 = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic abort = 1'b0;
  logic [LaneCountW-1:0] cfg_p = 5'd4;
  logic [WindowsW-1:0] cfg_windows = 8'(Windows);
  logic [4:0] cfg_last_r4 = 5'(LastR4);
  logic [LaneCountW-1:0] unfenced_count = 5'd4;
  logic half = 1'b0;
  logic no_apr = 1'b0;
  logic zero_bnd = 1'b0;

  wire issue_valid;
  wire [IssueW-1:0] issue;
  wire agu_init;
  wire agu_forward;
  wire busy;
  wire done;

  int errors = 0;
  int issued = 0;
  int finished = 0;

  mct_iter_seq dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .abort         (abort),
      .cfg_p         (cfg_p),
      .cfg_windows   (cfg_windows),
      .cfg_last_r4   (cfg_last_r4),
      .unfenced_count(unfenced_count),
      .half          (half),
      .no_apr        (no_apr),
      .zero_bnd      (zero_bnd),
      .issue_valid   (issue_valid),
      .issue         (issue),
      .agu_init      (agu_init),
      .agu_forward   (agu_forward),
      .busy          (busy),
      .done          (done)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("issue_valid known", !$isunknown(issue_valid));
    check("issue known", !$isunknown(issue));
    check("agu_init known", !$isunknown(agu_init));
    check("agu_forward known", !$isunknown(agu_forward));
    check("busy known", !$isunknown(busy));
    check("done known", !$isunknown(done));
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (issue_valid === 1'b1) issued++;
      if (done === 1'b1) finished++;
    end
  end

  // One pass of four lanes through every window: (Windows - 1) full windows and
  // a last window of LastR4 radix-4 steps
  initial begin
    repeat (4) @(negedge clk);
    check_outputs();
    check("idle in reset", busy === 1'b0 && issue_valid === 1'b0);
    rst_n = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check_outputs();
    end

    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (200) begin
      @(negedge clk);
      check_outputs();
    end
    check("steps issued", issued == (Windows - 1) * WindowR4 + LastR4);
    check("one done", finished == 1);
    check("idle after the pass", busy === 1'b0);

    if (errors == 0) $display("PASS gls_reset.iter_seq");
    else $display("FAIL gls_reset.iter_seq: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
