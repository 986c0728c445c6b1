// Reset and X check of a mct_iter_post netlist in Icarus
`timescale 1ns / 10ps
module tb_iter_post_reset;

  parameter int NumSiso = 16;
  parameter int AxiDataW = 256;
  localparam int Segments = (NumSiso >= 16) ? 4 : 2;
  localparam int JobW = 114;
  localparam int WordW = 8;
  localparam int ReadW = 64;
  localparam int AddrW = 40;
  localparam int BeatsW = 16;
  localparam int ResultW = 19;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic push = 1'b0;
  logic [JobW-1:0] push_job = '0;
  logic [ReadW-1:0] rd_data = '0;
  logic dma_dec_out_req_ready = 1'b0;
  logic dma_dec_out_ready = 1'b0;
  logic dma_dec_out_rsp_valid = 1'b0;
  logic [1:0] dma_dec_out_rsp_resp = '0;

  wire push_ready;
  wire [2*Segments-1:0] hold;
  wire verdict_valid;
  wire [1:0] verdict_ctx;
  wire verdict_crc_pass;
  wire verdict_stable;
  wire rd_en;
  wire [WordW-1:0] rd_word;
  wire dec_dma_out_req_valid;
  wire [AddrW-1:0] dec_dma_out_req_addr;
  wire [BeatsW-1:0] dec_dma_out_req_beats;
  wire dec_dma_out_valid;
  wire [AxiDataW-1:0] dec_dma_out_data;
  wire [AxiDataW/8-1:0] dec_dma_out_strb;
  wire dec_dma_out_last;
  wire result_valid;
  wire [ResultW-1:0] result;
  wire idle;

  int errors = 0;
  int results = 0;

  mct_iter_post dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .push                 (push),
      .push_job             (push_job),
      .push_ready           (push_ready),
      .hold                 (hold),
      .verdict_valid        (verdict_valid),
      .verdict_ctx          (verdict_ctx),
      .verdict_crc_pass     (verdict_crc_pass),
      .verdict_stable       (verdict_stable),
      .rd_en                (rd_en),
      .rd_word              (rd_word),
      .rd_data              (rd_data),
      .dec_dma_out_req_valid(dec_dma_out_req_valid),
      .dma_dec_out_req_ready(dma_dec_out_req_ready),
      .dec_dma_out_req_addr (dec_dma_out_req_addr),
      .dec_dma_out_req_beats(dec_dma_out_req_beats),
      .dec_dma_out_valid    (dec_dma_out_valid),
      .dma_dec_out_ready    (dma_dec_out_ready),
      .dec_dma_out_data     (dec_dma_out_data),
      .dec_dma_out_strb     (dec_dma_out_strb),
      .dec_dma_out_last     (dec_dma_out_last),
      .dma_dec_out_rsp_valid(dma_dec_out_rsp_valid),
      .dma_dec_out_rsp_resp (dma_dec_out_rsp_resp),
      .result_valid         (result_valid),
      .result               (result),
      .idle                 (idle)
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
    check("hold known", !$isunknown(hold));
    check("verdict_valid known", !$isunknown(verdict_valid));
    check("rd_en known", !$isunknown(rd_en));
    check("dec_dma_out_req_valid known", !$isunknown(dec_dma_out_req_valid));
    check("dec_dma_out_valid known", !$isunknown(dec_dma_out_valid));
    check("result_valid known", !$isunknown(result_valid));
    check("idle known", !$isunknown(idle));
  endtask

  always @(negedge clk) begin
    if (rst_n && result_valid === 1'b1) results++;
  end

  initial begin
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle and ready after reset", idle === 1'b1 && push_ready === 1'b1 && hold === '0);

    // The report of a skipped block (kind 2 in the top bits of the job) gives one
    // result, holds no buffer and reads nothing
    push_job = {2'd2, {(JobW - 2) {1'b0}}};
    push = 1'b1;
    @(negedge clk);
    push = 1'b0;
    repeat (20) begin
      @(negedge clk);
      check_outputs();
      check("no read for a report", rd_en === 1'b0);
      check("no output for a report", dec_dma_out_req_valid === 1'b0);
    end
    check("one result for the report", results == 1);
    check("idle after the report", idle === 1'b1 && hold === '0);

    if (errors == 0) $display("PASS gls_reset.iter_post");
    else $display("FAIL gls_reset.iter_post: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
