// Reset and X check of a mct_enc_staging netlist in Icarus
`timescale 1ns / 10ps
module tb_enc_staging_reset;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire copy_busy;
  wire copy_done;
  wire row_wr_valid;

  int errors = 0;

  mct_enc_staging dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_start    (1'b0),
      .wr_rows     ('0),
      .mat_wr      ('0),
      .mat_wr_last (1'b0),
      .copy_start  (1'b0),
      .copy_rows   ('0),
      .copy_busy   (copy_busy),
      .copy_done   (copy_done),
      .row_wr_valid(row_wr_valid),
      .row_wr_row  (),
      .row_wr_data ()
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("copy_busy known", !$isunknown(copy_busy));
    check("copy_done known", !$isunknown(copy_done));
    check("row_wr_valid known", !$isunknown(row_wr_valid));
  endtask

  initial begin
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle after reset", copy_busy === 1'b0 && copy_done === 1'b0 && row_wr_valid === 1'b0);

    if (errors == 0) $display("PASS gls_reset.enc_staging");
    else $display("FAIL gls_reset.enc_staging: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
