// Reset and X check of a mct_rr_walk_array (array 0) netlist in Icarus
`timescale 1ns / 10ps
module tb_rr_walk_array_reset;

  parameter int AxiDataW = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire [32-1:0] buf_rd_en;
  wire [32-1:0] buf_wr_en;

  int errors = 0;

  // Every input is held at zero, so only the reset can settle the flops
  mct_rr_walk_array dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       ('0),
      .s5_valid   ('0),
      .s5_tag     ('0),
      .s5_group   ('0),
      .s5_consume ('0),
      .s5_llr     ('0),
      .s5_init    ('0),
      .s6_valid   ('0),
      .s6_first   ('0),
      .buf_rd_data('0),
      .buf_rd_en  (buf_rd_en),
      .buf_wr_en  (buf_wr_en)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic ok);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("buf_rd_en known", !$isunknown(buf_rd_en));
    check("buf_wr_en known", !$isunknown(buf_wr_en));
    check("buf_rd_en zero", buf_rd_en === '0);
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

    if (errors == 0) $display("PASS gls_reset.rr_walk_array");
    else $display("FAIL gls_reset.rr_walk_array: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
