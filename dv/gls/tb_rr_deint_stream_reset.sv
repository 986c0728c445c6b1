// Reset and X check of a mct_rr_deint_stream (stream 0, 4 engines) netlist in Icarus
`timescale 1ns / 10ps
module tb_rr_deint_stream_reset;

  parameter int AxiDataW = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire row_empty;
  wire [2-1:0] row_count;

  int errors = 0;

  // Every input is held at zero, so only the reset can settle the flops
  mct_rr_deint_stream dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_valid('0),
      .sel       ('0),
      .rd_data   ('0),
      .db        ('0),
      .db_row    ('0),
      .start     ('0),
      .row_pop   ('0),
      .chunk_fire('0),
      .col       ('0),
      .filler    ('0),
      .bank_lane ('0),
      .row_empty (row_empty),
      .row_count (row_count)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic ok);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("row_empty known", !$isunknown(row_empty));
    check("row_count known", !$isunknown(row_count));
    check("row_count zero", row_count === '0);
    check("row_empty high", row_empty === 1'b1);
  endtask

  initial begin
    // Reset with the clock running, then idle
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      check_outputs();
    end

    if (errors == 0) $display("PASS gls_reset.rr_deint_stream");
    else $display("FAIL gls_reset.rr_deint_stream: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
