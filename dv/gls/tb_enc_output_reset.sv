// Reset and X check of a mct_enc_output netlist in Icarus
`timescale 1ns / 10ps
module tb_enc_output_reset;

  parameter int AxiDataW = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire push_ready;
  wire busy;
  wire stopping;
  wire done;
  wire req_valid;
  wire out_valid;

  int errors = 0;

  mct_enc_output dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .push_valid           (1'b0),
      .push_data            ('0),
      .push_strb            ('0),
      .push_last            (1'b0),
      .push_ready           (push_ready),
      .start                (1'b0),
      .start_addr           ('0),
      .start_beats          ('0),
      .job_stop             (1'b0),
      .busy                 (busy),
      .stopping             (stopping),
      .done                 (done),
      .done_stopped         (),
      .enc_dma_out_req_valid(req_valid),
      .dma_enc_out_req_ready(1'b0),
      .enc_dma_out_req_addr (),
      .enc_dma_out_req_beats(),
      .enc_dma_out_valid    (out_valid),
      .dma_enc_out_ready    (1'b0),
      .enc_dma_out_data     (),
      .enc_dma_out_strb     (),
      .enc_dma_out_last     ()
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("push_ready known", !$isunknown(push_ready));
    check("busy known", !$isunknown(busy));
    check("stopping known", !$isunknown(stopping));
    check("done known", !$isunknown(done));
    check("req_valid known", !$isunknown(req_valid));
    check("out_valid known", !$isunknown(out_valid));
  endtask

  initial begin
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle after reset", busy === 1'b0 && req_valid === 1'b0 && out_valid === 1'b0);

    if (errors == 0) $display("PASS gls_reset.enc_output");
    else $display("FAIL gls_reset.enc_output: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
