// Reset and X check of a mct_rr_db_fill netlist in Icarus
`timescale 1ns / 10ps
module tb_rr_db_fill_reset;

  parameter int AxiDataW = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire done;
  wire llr_ready;
  wire [96-1:0] buf_wr_en;

  int errors = 0;

  // Every input is held at zero, so only the reset can settle the flops
  mct_rr_db_fill dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_n     ('0),
      .cfg_y_kept('0),
      .cfg_e     ('0),
      .start     ('0),
      .kill      ('0),
      .llr_valid ('0),
      .llr_data  ('0),
      .done      (done),
      .llr_ready (llr_ready),
      .buf_wr_en (buf_wr_en)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic ok);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("done known", !$isunknown(done));
    check("llr_ready known", !$isunknown(llr_ready));
    check("buf_wr_en known", !$isunknown(buf_wr_en));
    check("done low", done === 1'b0);
    check("buf_wr_en zero", buf_wr_en === '0);
  endtask

  initial begin
    // Reset with the clock running, then idle
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      check_outputs();
    end

    if (errors == 0) $display("PASS gls_reset.rr_db_fill");
    else $display("FAIL gls_reset.rr_db_fill: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
