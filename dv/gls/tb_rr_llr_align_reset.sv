// Reset and X check of a mct_rr_llr_align netlist in Icarus
`timescale 1ns / 10ps
module tb_rr_llr_align_reset;

  parameter int AxiDataW = 256;
  localparam int AvailW = $clog2(AxiDataW / 8) + 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire in_ready;
  wire [AvailW-1:0] avail;

  int errors = 0;

  // Every input is held at zero, so only the reset can settle the flops
  mct_rr_llr_align dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     ('0),
      .in_valid  ('0),
      .in_data   ('0),
      .take      ('0),
      .take_count('0),
      .in_ready  (in_ready),
      .avail     (avail)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic ok);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("in_ready known", !$isunknown(in_ready));
    check("avail known", !$isunknown(avail));
    check("avail zero", avail === '0);
  endtask

  initial begin
    // Reset with the clock running, then idle
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      check_outputs();
    end

    if (errors == 0) $display("PASS gls_reset.rr_llr_align");
    else $display("FAIL gls_reset.rr_llr_align: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
