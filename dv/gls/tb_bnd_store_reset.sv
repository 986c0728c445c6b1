// Reset and X check of a mct_bnd_store netlist in Icarus, port widths from the netlist
`timescale 1ns / 10ps
module tb_bnd_store_reset;

  parameter int NumSiso = 2;
  parameter int Segments = 2;
  parameter int CfgW = 64;
  parameter int SegCtxW = 4;
  parameter int RankW = 10;
  parameter int IssueW = 32;
  parameter int TailW = 320;
  parameter int MetricsW = 80;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire [NumSiso*MetricsW-1:0] init_alpha;
  wire [NumSiso*MetricsW-1:0] init_beta;
  wire [Segments-1:0] idle;

  int errors = 0;

  mct_bnd_store dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_cfg        ({CfgW{1'b0}}),
      .seg_ctx        ({SegCtxW{1'b0}}),
      .seg_owned      ({Segments{1'b0}}),
      .fence_mask     ({NumSiso{1'b0}}),
      .engine_rank    ({RankW{1'b0}}),
      .rd_valid       ({Segments{1'b0}}),
      .rd_issue       ({IssueW{1'b0}}),
      .tail_beta      ({TailW{1'b0}}),
      .init_alpha     (init_alpha),
      .init_beta      (init_beta),
      .out_beta_valid ({NumSiso{1'b0}}),
      .out_beta       ({NumSiso * MetricsW{1'b0}}),
      .out_alpha_valid({NumSiso{1'b0}}),
      .out_alpha      ({NumSiso * MetricsW{1'b0}}),
      .idle           (idle)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic passed);
    if (!passed) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  // Reset with the clock running, then idle inputs: every group must report idle
  initial begin
    repeat (4) @(negedge clk);
    check("idle known in reset", !$isunknown(idle));
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      check("idle after reset", idle === {Segments{1'b1}});
    end

    if (errors == 0) $display("PASS gls_reset.bnd_store");
    else $display("FAIL gls_reset.bnd_store: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
