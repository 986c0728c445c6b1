// Reset and X check of a mct_regs_apb netlist in Icarus
`timescale 1ns / 10ps
module tb_regs_apb_reset;

  parameter int NumQueues = 8;
  localparam int QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int QueueIdW = 3;
  localparam logic [31:0] IdValue = 32'h4D43_5444;
  localparam logic [31:0] StatusQuiescent = 32'h0000_0001;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [NumQueues-1:0] head_valid = '0;
  logic [NumQueues-1:0] slot_free = '0;
  logic [NumQueues-1:0] enable = '0;

  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  wire access;
  wire write;
  wire [16:0] write_bits;
  wire tables_write;
  wire perf_clear;
  wire queue_hit;
  wire [NumQueues-1:0] queue_onehot;
  wire [QueueSelW-1:0] queue_sel;
  wire [5:0] queue_offset;
  wire [QueueSelW-1:0] stats_sel;
  wire [3:0] stats_word;
  wire [NumQueues-1:0] stats_snapshot;
  wire [NumQueues-1:0] stats_clear;
  wire done_written;
  wire [NumQueues-1:0] error_pause;
  wire [NumQueues-1:0] arbiter_eligible;
  wire accept_flush;

  int errors = 0;

  // Units answer with nothing: no table hit, zero read data, every idle flag set
  mct_regs_apb dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (3'b000),
      .pready              (pready),
      .prdata              (prdata),
      .pslverr             (pslverr),
      .access              (access),
      .write               (write),
      .write_bits          (write_bits),
      .tables_write        (tables_write),
      .perf_clear          (perf_clear),
      .queue_hit           (queue_hit),
      .queue_onehot        (queue_onehot),
      .queue_sel           (queue_sel),
      .queue_offset        (queue_offset),
      .stats_sel           (stats_sel),
      .stats_word          (stats_word),
      .stats_snapshot      (stats_snapshot),
      .stats_clear         (stats_clear),
      .tables_hit          (1'b0),
      .tables_error        (1'b0),
      .tables_data         (32'h0),
      .perf_cycles         (32'h0),
      .perf_busy           (32'h0),
      .perf_blocks         (32'h0),
      .perf_idle_ready     (32'h0),
      .perf_idle_not_ready (32'h0),
      .perf_idle_max       (32'h0),
      .perf_engine_busy    (32'h0),
      .perf_running_max    (32'h0),
      .perf_drain_wait     (32'h0),
      .ring_error          (1'b0),
      .ring_data           (32'h0),
      .stats_data          (32'h0),
      .ctx_regs_idle       (1'b1),
      .dma_regs_idle       (1'b1),
      .cpl_idle            (1'b1),
      .done_valid          (1'b0),
      .done_queue          ({QueueIdW{1'b0}}),
      .done_ok             (1'b0),
      .done_written        (done_written),
      .error_pause         (error_pause),
      .coalesce_raise      ({NumQueues{1'b0}}),
      .irq                 (irq),
      .ctx_regs_head_valid (head_valid),
      .ctx_regs_head_class ({NumQueues{2'd0}}),
      .ctx_regs_room_decode(1'b1),
      .ctx_regs_room_encode(1'b1),
      .slot_free           (slot_free),
      .enable              (enable),
      .pause               ({NumQueues{1'b0}}),
      .flush_busy          ({NumQueues{1'b0}}),
      .flush_access        ({NumQueues{1'b0}}),
      .flush_ready         ({NumQueues{1'b0}}),
      .arbiter_eligible    (arbiter_eligible),
      .accept_valid        (1'b0),
      .accept_queue        ({QueueIdW{1'b0}}),
      .accept_flush        (accept_flush)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("pready known", !$isunknown(pready));
    check("pslverr known", !$isunknown(pslverr));
    check("irq known", !$isunknown(irq));
    check("access known", !$isunknown(access));
    check("write known", !$isunknown(write));
    check("tables_write known", !$isunknown(tables_write));
    check("perf_clear known", !$isunknown(perf_clear));
    check("stats strobes known", !$isunknown({stats_snapshot, stats_clear}));
    check("done_written known", !$isunknown(done_written));
    check("error_pause known", !$isunknown(error_pause));
    check("arbiter_eligible known", !$isunknown(arbiter_eligible));
    check("accept_flush known", !$isunknown(accept_flush));
  endtask

  // One APB transfer, setup then access phase, back with the response
  task automatic apb(input logic is_write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output logic error);
    int cycles;
    @(negedge clk);
    paddr  = address;
    pwrite = is_write;
    pwdata = data;
    pstrb  = is_write ? 4'hf : 4'h0;
    psel   = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    cycles  = 0;
    do begin
      @(negedge clk);
      check_outputs();
      cycles++;
    end while (!(pready === 1'b1) && cycles < 10);
    check("pready within 10 cycles", pready === 1'b1);
    read_data = prdata;
    error = pslverr;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    logic error;

    // Reset with the clock running
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("no response or interrupt after reset", pready === 1'b0 && irq === 1'b0);

    // ID and STATUS read back, a write to ID and an unmapped page refused
    apb(1'b0, 12'h000, 32'h0, data, error);
    check("ID reads MCTD", data === IdValue && error === 1'b0);
    apb(1'b0, 12'h00C, 32'h0, data, error);
    check("STATUS reads quiescent", data === StatusQuiescent && error === 1'b0);
    apb(1'b1, 12'h000, 32'hffff_ffff, data, error);
    check("write to ID refused", error === 1'b1);
    apb(1'b0, 12'hF00, 32'h0, data, error);
    check("unmapped page refused", error === 1'b1);

    // A valid head with a free slot and room becomes eligible two cycles later
    head_valid = 1;
    slot_free = 1;
    enable = 1;
    repeat (3) begin
      @(negedge clk);
      check_outputs();
    end
    check("queue 0 eligible", arbiter_eligible[0] === 1'b1);

    if (errors == 0) $display("PASS gls_reset.regs_apb");
    else $display("FAIL gls_reset.regs_apb: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
