// Reset and X check of a mct_rr_job_seq netlist in Icarus
`timescale 1ns / 10ps
module tb_rr_job_seq_reset;

  parameter int AxiDataW = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire  rr_ctx_job_ready;
  wire  front_load;
  wire  llr_start;
  wire  llr_next;
  wire  llr_stop;
  wire  walk_start;
  wire  hout_start;
  wire  hin_start;
  wire  hout_stream_start;
  wire  walk_kill;
  wire  handoff;
  wire  error;
  wire  aborted;
  wire  halt;
  wire  next_halt;

  int   errors = 0;

  // Every input is held at zero, so only the reset can settle the flops
  mct_rr_job_seq dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_rr_job_valid ('0),
      .ctx_rr_job       ('0),
      .ctx_rr_abort     ('0),
      .buffer_busy      ('0),
      .hout_back        ('0),
      .back_valid       ('0),
      .walk_done        ('0),
      .hout_done        ('0),
      .hout_taken       ('0),
      .streams_quiet    ('0),
      .llr_issuing      ('0),
      .llr_error        ('0),
      .llr_error_next   ('0),
      .llr_reason       ('0),
      .hin_error        ('0),
      .hin_reason       ('0),
      .hout_error       ('0),
      .hout_reason      ('0),
      .rr_ctx_job_ready (rr_ctx_job_ready),
      .front_load       (front_load),
      .llr_start        (llr_start),
      .llr_next         (llr_next),
      .llr_stop         (llr_stop),
      .walk_start       (walk_start),
      .hout_start       (hout_start),
      .hin_start        (hin_start),
      .hout_stream_start(hout_stream_start),
      .walk_kill        (walk_kill),
      .handoff          (handoff),
      .error            (error),
      .aborted          (aborted),
      .halt             (halt),
      .next_halt        (next_halt)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic ok);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("rr_ctx_job_ready known", !$isunknown(rr_ctx_job_ready));
    check("front_load known", !$isunknown(front_load));
    check("llr_start known", !$isunknown(llr_start));
    check("llr_next known", !$isunknown(llr_next));
    check("llr_stop known", !$isunknown(llr_stop));
    check("walk_start known", !$isunknown(walk_start));
    check("hout_start known", !$isunknown(hout_start));
    check("hin_start known", !$isunknown(hin_start));
    check("hout_stream_start known", !$isunknown(hout_stream_start));
    check("walk_kill known", !$isunknown(walk_kill));
    check("handoff known", !$isunknown(handoff));
    check("error known", !$isunknown(error));
    check("aborted known", !$isunknown(aborted));
    check("halt known", !$isunknown(halt));
    check("next_halt known", !$isunknown(next_halt));
    check("front_load low", front_load === 1'b0);
    check("llr_start low", llr_start === 1'b0);
    check("walk_start low", walk_start === 1'b0);
    check("hout_start low", hout_start === 1'b0);
    check("hin_start low", hin_start === 1'b0);
    check("handoff low", handoff === 1'b0);
    check("error low", error === 1'b0);
    check("aborted low", aborted === 1'b0);
  endtask

  initial begin
    // Reset with the clock running, then idle
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      check_outputs();
    end

    if (errors == 0) $display("PASS gls_reset.rr_job_seq");
    else $display("FAIL gls_reset.rr_job_seq: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
