// Reset and X check of a mct_enc_trellis netlist in Icarus
`timescale 1ns / 10ps
module tb_enc_trellis_reset;

  // enc_mat_wr_t: valid, row, two columns, three streams of eight values and the mask
  localparam int MatWrW = 1 + 8 + 2 * 5 + 3 * 8 + 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire busy;
  wire done;
  wire [MatWrW-1:0] mat_wr;

  int errors = 0;

  mct_enc_trellis dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (1'b0),
      .cfg_code    ('0),
      .cfg_k       ('0),
      .cfg_arp     ('0),
      .cfg_n_mod7  ('0),
      .cfg_filler  ('0),
      .cfg_nd      ('0),
      .cfg_rows    ('0),
      .cfg_qpp_pos ('0),
      .cfg_qpp_step('0),
      .cfg_qpp_grow('0),
      .busy        (busy),
      .done        (done),
      .nat_word    (),
      .nat_byte    ('0),
      .bank_word   (),
      .bank_bit    ('0),
      .mat_wr      (mat_wr)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("busy known", !$isunknown(busy));
    check("done known", !$isunknown(done));
    check("mat_wr.valid known", !$isunknown(mat_wr[MatWrW-1]));
  endtask

  initial begin
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle after reset", busy === 1'b0 && done === 1'b0 && mat_wr[MatWrW-1] === 1'b0);

    if (errors == 0) $display("PASS gls_reset.enc_trellis");
    else $display("FAIL gls_reset.enc_trellis: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
