// Reset and X check of a mct_rr_hout_write netlist in Icarus
`timescale 1ns / 10ps
module tb_rr_hout_write_reset;

  parameter int AxiDataW = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire  beat_ready;
  wire  rr_dma_hout_req_valid;
  wire  rr_dma_hout_valid;
  wire  rr_dma_hout_last;
  wire  issuing;
  wire  quiet;
  wire  req_fire;
  wire  started;
  wire  finished;
  wire  error;

  int   errors = 0;

  // Every input is held at zero, so only the reset can settle the flops
  mct_rr_hout_write dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                ('0),
      .stop                 ('0),
      .stream               ('0),
      .addr                 ('0),
      .kw_beats             ('0),
      .k0_beat              ('0),
      .k0_partial           ('0),
      .k0_lane              ('0),
      .front_load           ('0),
      .hout_back            ('0),
      .beat_valid           ('0),
      .beat_data            ('0),
      .dma_rr_hout_req_ready('0),
      .dma_rr_hout_ready    ('0),
      .dma_rr_hout_rsp_valid('0),
      .dma_rr_hout_rsp_resp ('0),
      .beat_ready           (beat_ready),
      .rr_dma_hout_req_valid(rr_dma_hout_req_valid),
      .rr_dma_hout_valid    (rr_dma_hout_valid),
      .rr_dma_hout_last     (rr_dma_hout_last),
      .issuing              (issuing),
      .quiet                (quiet),
      .req_fire             (req_fire),
      .started              (started),
      .finished             (finished),
      .error                (error)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic ok);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("beat_ready known", !$isunknown(beat_ready));
    check("rr_dma_hout_req_valid known", !$isunknown(rr_dma_hout_req_valid));
    check("rr_dma_hout_valid known", !$isunknown(rr_dma_hout_valid));
    check("rr_dma_hout_last known", !$isunknown(rr_dma_hout_last));
    check("issuing known", !$isunknown(issuing));
    check("quiet known", !$isunknown(quiet));
    check("req_fire known", !$isunknown(req_fire));
    check("started known", !$isunknown(started));
    check("finished known", !$isunknown(finished));
    check("error known", !$isunknown(error));
    check("rr_dma_hout_req_valid low", rr_dma_hout_req_valid === 1'b0);
    check("rr_dma_hout_valid low", rr_dma_hout_valid === 1'b0);
    check("req_fire low", req_fire === 1'b0);
    check("started low", started === 1'b0);
    check("error low", error === 1'b0);
  endtask

  initial begin
    // Reset with the clock running, then idle
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      check_outputs();
    end

    if (errors == 0) $display("PASS gls_reset.rr_hout_write");
    else $display("FAIL gls_reset.rr_hout_write: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
