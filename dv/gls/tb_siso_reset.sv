// Reset and X check of a mct_siso netlist in Icarus
`timescale 1ns / 10ps
module tb_siso_reset;

  localparam int ScaleW = 5;
  localparam int ChW = 6;
  localparam int ExtW = 12;
  localparam int MetricsW = 8 * 10;
  localparam int WindowSteps = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cfg_algo = 1'b0;
  logic [ScaleW-1:0] cfg_scale = 5'd16;
  logic cfg_code = 1'b0;
  logic in_valid = 1'b0;
  logic in_first = 1'b0;
  logic in_last = 1'b0;
  logic in_lane_first = 1'b0;
  logic in_lane_last = 1'b0;
  logic [2*ChW-1:0] in_sys = '0;
  logic [2*ExtW-1:0] in_apr = '0;
  logic [2*ChW-1:0] in_par = '0;
  logic [MetricsW-1:0] in_alpha_init = '0;
  logic [MetricsW-1:0] in_beta_init = '0;

  wire out_valid;
  wire out_last;
  wire [2*ExtW-1:0] out_ext;
  wire [1:0] out_hd;
  wire out_beta_valid;
  wire [MetricsW-1:0] out_beta;
  wire out_alpha_valid;
  wire [MetricsW-1:0] out_alpha;
  wire idle;

  int errors = 0;
  int outputs_seen = 0;
  int betas_seen = 0;
  int alphas_seen = 0;

  mct_siso dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_algo       (cfg_algo),
      .cfg_scale      (cfg_scale),
      .cfg_code       (cfg_code),
      .in_valid       (in_valid),
      .in_first       (in_first),
      .in_last        (in_last),
      .in_lane_first  (in_lane_first),
      .in_lane_last   (in_lane_last),
      .in_sys         (in_sys),
      .in_apr         (in_apr),
      .in_par         (in_par),
      .in_alpha_init  (in_alpha_init),
      .in_beta_init   (in_beta_init),
      .out_valid      (out_valid),
      .out_last       (out_last),
      .out_ext        (out_ext),
      .out_hd         (out_hd),
      .out_beta_valid (out_beta_valid),
      .out_beta       (out_beta),
      .out_alpha_valid(out_alpha_valid),
      .out_alpha      (out_alpha),
      .idle           (idle)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  // Sampled on every falling edge
  task automatic check_outputs();
    check("out_valid known", !$isunknown(out_valid));
    check("out_last known", !$isunknown(out_last));
    check("out_beta_valid known", !$isunknown(out_beta_valid));
    check("out_alpha_valid known", !$isunknown(out_alpha_valid));
    check("idle known", !$isunknown(idle));
    if (out_valid === 1'b1) begin
      outputs_seen++;
      check("out_ext known", !$isunknown(out_ext));
      check("out_hd known", !$isunknown(out_hd));
    end
    if (out_beta_valid === 1'b1) begin
      betas_seen++;
      check("out_beta known", !$isunknown(out_beta));
    end
    if (out_alpha_valid === 1'b1) begin
      alphas_seen++;
      check("out_alpha known", !$isunknown(out_alpha));
    end
  endtask

  initial begin
    // Reset with the clock running
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end

    // One window that is both first and last of its lane
    for (int step = 0; step < WindowSteps; step++) begin
      in_valid = 1'b1;
      in_first = step == 0;
      in_last = step == WindowSteps - 1;
      in_lane_first = 1'b1;
      in_lane_last = 1'b1;
      in_sys = 12'($urandom);
      in_apr = 24'($urandom) & 24'h07f07f;
      in_par = 12'($urandom);
      @(negedge clk);
      check_outputs();
    end
    in_valid = 1'b0;
    repeat (3 * WindowSteps) begin
      @(negedge clk);
      check_outputs();
    end

    check("idle at the end", idle === 1'b1);
    if (outputs_seen != WindowSteps || betas_seen != 1 || alphas_seen != 1) begin
      errors++;
      $display("%0d output steps, %0d betas and %0d alphas, expected %0d, 1 and 1", outputs_seen,
               betas_seen, alphas_seen, WindowSteps);
    end
    if (errors == 0) $display("PASS gls_reset.siso");
    else $display("FAIL gls_reset.siso: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
