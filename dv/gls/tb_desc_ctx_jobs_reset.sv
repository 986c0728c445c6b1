// Reset and X check of a mct_desc_ctx_jobs netlist in Icarus
`timescale 1ns / 10ps
module tb_desc_ctx_jobs_reset;

  parameter int NumQueues = 8;

  // Port widths of the flattened structs. Icarus cannot read the packages, and a
  // stale width shows up as a port size warning, which fails the run.
  localparam int DescW = 390;
  localparam int SetupW = 372;
  localparam int RrJobW = 455;
  localparam int RrDoneW = 14;
  localparam int DecCfgW = 460;
  localparam int DecResultW = 19;
  localparam int CplW = 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic accept_valid = 1'b0;
  logic [2:0] accept_queue = '0;
  logic [11:0] accept_sq_index = '0;
  logic [DescW-1:0] accept_desc = '0;
  logic [NumQueues-1:0] regs_ctx_abort = '0;
  logic [23:0] crc_poly1 = '0;
  logic [23:0] crc_poly2 = '0;
  logic [159:0] colperm = '0;
  logic setup_start_ready = 1'b0;
  logic setup_done_valid = 1'b0;
  logic [SetupW-1:0] setup_result = '0;
  logic cb_ctx_alloc_ready = 1'b0;
  logic [10:0] cb_ctx_alloc_base = '0;
  logic rr_ctx_job_ready = 1'b0;
  logic rr_ctx_done_valid = 1'b0;
  logic [RrDoneW-1:0] rr_ctx_done = '0;
  logic dec_ctx_commit = 1'b0;
  logic dec_ctx_result_valid = 1'b0;
  logic [DecResultW-1:0] dec_ctx_result = '0;
  logic [2:0] cpl_read_slot = '0;
  logic cpl_taken = 1'b0;

  wire [2:0] accept_slot;
  wire jobs_room;
  wire jobs_empty;
  wire setup_start_valid;
  wire [12:0] setup_k;
  wire [12:0] setup_f1;
  wire [12:0] setup_f2;
  wire [14:0] setup_ncb;
  wire [1:0] setup_rv;
  wire setup_code;
  wire [47:0] setup_increment;
  wire ctx_cb_alloc_valid;
  wire [10:0] ctx_cb_alloc_words;
  wire ctx_rr_job_valid;
  wire [RrJobW-1:0] ctx_rr_job;
  wire [7:0] ctx_rr_abort;
  wire ctx_dec_cfg_valid;
  wire [DecCfgW-1:0] ctx_dec_cfg;
  wire ctx_dec_pending;
  wire [7:0] ctx_dec_abort;
  wire [7:0] cpl_ready;
  wire [CplW-1:0] cpl_read;
  wire cpl_read_code;

  int errors = 0;

  mct_desc_ctx_jobs dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .accept_valid        (accept_valid),
      .accept_queue        (accept_queue),
      .accept_sq_index     (accept_sq_index),
      .accept_desc         (accept_desc),
      .accept_slot         (accept_slot),
      .regs_ctx_abort      (regs_ctx_abort),
      .regs_ctx_crc_poly1  (crc_poly1),
      .regs_ctx_crc_poly2  (crc_poly2),
      .regs_ctx_colperm    (colperm),
      .jobs_room           (jobs_room),
      .jobs_empty          (jobs_empty),
      .setup_start_valid   (setup_start_valid),
      .setup_start_ready   (setup_start_ready),
      .setup_k             (setup_k),
      .setup_f1            (setup_f1),
      .setup_f2            (setup_f2),
      .setup_ncb           (setup_ncb),
      .setup_rv            (setup_rv),
      .setup_code          (setup_code),
      .setup_increment     (setup_increment),
      .setup_done_valid    (setup_done_valid),
      .setup_result        (setup_result),
      .ctx_cb_alloc_valid  (ctx_cb_alloc_valid),
      .cb_ctx_alloc_ready  (cb_ctx_alloc_ready),
      .ctx_cb_alloc_words  (ctx_cb_alloc_words),
      .cb_ctx_alloc_base   (cb_ctx_alloc_base),
      .ctx_rr_job_valid    (ctx_rr_job_valid),
      .rr_ctx_job_ready    (rr_ctx_job_ready),
      .ctx_rr_job          (ctx_rr_job),
      .rr_ctx_done_valid   (rr_ctx_done_valid),
      .rr_ctx_done         (rr_ctx_done),
      .ctx_rr_abort        (ctx_rr_abort),
      .ctx_dec_cfg_valid   (ctx_dec_cfg_valid),
      .ctx_dec_cfg         (ctx_dec_cfg),
      .ctx_dec_pending     (ctx_dec_pending),
      .dec_ctx_commit      (dec_ctx_commit),
      .dec_ctx_result_valid(dec_ctx_result_valid),
      .dec_ctx_result      (dec_ctx_result),
      .ctx_dec_abort       (ctx_dec_abort),
      .cpl_ready           (cpl_ready),
      .cpl_read_slot       (cpl_read_slot),
      .cpl_read            (cpl_read),
      .cpl_read_code       (cpl_read_code),
      .cpl_taken           (cpl_taken)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  // The table's data flops have no reset, so only the control outputs must be known
  task automatic check_outputs();
    check("accept_slot known", !$isunknown(accept_slot));
    check("jobs_room known", !$isunknown(jobs_room));
    check("jobs_empty known", !$isunknown(jobs_empty));
    check("setup_start_valid known", !$isunknown(setup_start_valid));
    check("ctx_cb_alloc_valid known", !$isunknown(ctx_cb_alloc_valid));
    check("ctx_rr_job_valid known", !$isunknown(ctx_rr_job_valid));
    check("ctx_rr_abort known", !$isunknown(ctx_rr_abort));
    check("ctx_dec_cfg_valid known", !$isunknown(ctx_dec_cfg_valid));
    check("ctx_dec_pending known", !$isunknown(ctx_dec_pending));
    check("ctx_dec_abort known", !$isunknown(ctx_dec_abort));
    check("cpl_ready known", !$isunknown(cpl_ready));
  endtask

  initial begin
    // Reset with the clock running
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("empty after reset", jobs_empty === 1'b1 && jobs_room === 1'b1 && accept_slot === 3'd0);
    check("idle after reset",
          setup_start_valid === 1'b0 && ctx_cb_alloc_valid === 1'b0 &&
          ctx_rr_job_valid === 1'b0 && ctx_dec_cfg_valid === 1'b0 &&
          ctx_dec_pending === 1'b0 && cpl_ready === '0 && ctx_rr_abort === '0);

    // One job, which must reach the setup request with the fields it came with
    accept_desc  = '1;
    accept_valid = 1'b1;
    @(negedge clk);
    accept_valid = 1'b0;
    accept_desc  = '0;
    repeat (2) begin
      @(negedge clk);
      check_outputs();
    end
    check("job accepted", jobs_empty === 1'b0 && accept_slot === 3'd1 && ctx_dec_pending === 1'b1);
    check("setup requested", setup_start_valid === 1'b1);
    check("setup fields", setup_k === '1 && setup_f1 === '1 && setup_f2 === '1 && setup_ncb === '1);

    if (errors == 0) $display("PASS reset.desc_ctx_jobs");
    else $display("FAIL reset.desc_ctx_jobs: %0d failed checks", errors);
    $finish;
  end

endmodule
