// Reset and X check of a mct_rr_fetch netlist in Icarus
`timescale 1ns / 10ps
module tb_rr_fetch_reset;

  parameter int AxiDataW = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire  rr_dma_llr_req_valid;
  wire  rr_dma_llr_ready;
  wire  rr_dma_hin_req_valid;
  wire  rr_dma_hin_ready;
  wire  llr_valid;
  wire  hin_valid;
  wire  llr_issuing;
  wire  reads_quiet;
  wire  llr_error;
  wire  llr_error_next;
  wire  hin_error;

  int   errors = 0;

  // Every input is held at zero, so only the reset can settle the flops
  mct_rr_fetch dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .front_load          ('0),
      .stop                ('0),
      .next_stop           ('0),
      .llr_stop            ('0),
      .llr_next            ('0),
      .llr_addr            ('0),
      .e                   ('0),
      .hin_addr            ('0),
      .kw_beats            ('0),
      .k0_beat             ('0),
      .k0_partial          ('0),
      .hout_back           ('0),
      .llr_start           ('0),
      .hin_start           ('0),
      .dma_rr_llr_req_ready('0),
      .dma_rr_llr_valid    ('0),
      .dma_rr_llr_data     ('0),
      .dma_rr_llr_resp     ('0),
      .dma_rr_hin_req_ready('0),
      .dma_rr_hin_valid    ('0),
      .dma_rr_hin_data     ('0),
      .dma_rr_hin_resp     ('0),
      .llr_ready           ('0),
      .hin_ready           ('0),
      .rr_dma_llr_req_valid(rr_dma_llr_req_valid),
      .rr_dma_llr_ready    (rr_dma_llr_ready),
      .rr_dma_hin_req_valid(rr_dma_hin_req_valid),
      .rr_dma_hin_ready    (rr_dma_hin_ready),
      .llr_valid           (llr_valid),
      .hin_valid           (hin_valid),
      .llr_issuing         (llr_issuing),
      .reads_quiet         (reads_quiet),
      .llr_error           (llr_error),
      .llr_error_next      (llr_error_next),
      .hin_error           (hin_error)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic ok);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("rr_dma_llr_req_valid known", !$isunknown(rr_dma_llr_req_valid));
    check("rr_dma_llr_ready known", !$isunknown(rr_dma_llr_ready));
    check("rr_dma_hin_req_valid known", !$isunknown(rr_dma_hin_req_valid));
    check("rr_dma_hin_ready known", !$isunknown(rr_dma_hin_ready));
    check("llr_valid known", !$isunknown(llr_valid));
    check("hin_valid known", !$isunknown(hin_valid));
    check("llr_issuing known", !$isunknown(llr_issuing));
    check("reads_quiet known", !$isunknown(reads_quiet));
    check("llr_error known", !$isunknown(llr_error));
    check("llr_error_next known", !$isunknown(llr_error_next));
    check("hin_error known", !$isunknown(hin_error));
    check("rr_dma_llr_req_valid low", rr_dma_llr_req_valid === 1'b0);
    check("rr_dma_hin_req_valid low", rr_dma_hin_req_valid === 1'b0);
    check("llr_valid low", llr_valid === 1'b0);
    check("hin_valid low", hin_valid === 1'b0);
    check("llr_error low", llr_error === 1'b0);
    check("hin_error low", hin_error === 1'b0);
  endtask

  initial begin
    // Reset with the clock running, then idle
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      check_outputs();
    end

    if (errors == 0) $display("PASS gls_reset.rr_fetch");
    else $display("FAIL gls_reset.rr_fetch: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
