// Reset and X check of a mct_dma_read netlist in Icarus
`timescale 1ns / 10ps
module tb_dma_read_reset;

  parameter int AxiDataW = 256;
  localparam int Clients = 4;
  localparam int AddrW = 40;
  localparam int BeatsW = 16;
  localparam int IdW = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Clients-1:0] req_valid = '0;
  logic [Clients*AddrW-1:0] req_addr = '0;
  logic [Clients*BeatsW-1:0] req_beats = '0;
  logic [Clients-1:0] rd_ready = '0;
  logic arready = 1'b0;
  logic [IdW-1:0] rid = '0;
  logic [AxiDataW-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;

  wire [Clients-1:0] req_ready;
  wire [Clients-1:0] rd_valid;
  wire [Clients*AxiDataW-1:0] rd_data;
  wire [Clients-1:0] rd_last;
  wire [Clients*2-1:0] rd_resp;
  wire idle;
  wire [IdW-1:0] arid;
  wire [AddrW-1:0] araddr;
  wire [7:0] arlen;
  wire arvalid;
  wire rready;

  int errors = 0;

  mct_dma_read dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clients_dma_rd_req_valid(req_valid),
      .dma_clients_rd_req_ready(req_ready),
      .clients_dma_rd_req_addr (req_addr),
      .clients_dma_rd_req_beats(req_beats),
      .dma_clients_rd_valid    (rd_valid),
      .clients_dma_rd_ready    (rd_ready),
      .dma_clients_rd_data     (rd_data),
      .dma_clients_rd_last     (rd_last),
      .dma_clients_rd_resp     (rd_resp),
      .idle                    (idle),
      .m_axi_arid              (arid),
      .m_axi_araddr            (araddr),
      .m_axi_arlen             (arlen),
      .m_axi_arvalid           (arvalid),
      .m_axi_arready           (arready),
      .m_axi_rid               (rid),
      .m_axi_rdata             (rdata),
      .m_axi_rresp             (rresp),
      .m_axi_rlast             (rlast),
      .m_axi_rvalid            (rvalid),
      .m_axi_rready            (rready)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  task automatic check_outputs();
    check("req_ready known", !$isunknown(req_ready));
    check("rd_valid known", !$isunknown(rd_valid));
    check("idle known", !$isunknown(idle));
    check("arvalid known", !$isunknown(arvalid));
    check("rready known", !$isunknown(rready));
  endtask

  initial begin
    logic [AxiDataW-1:0] beat;
    int cycles;

    // Reset with the clock running
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle after reset", idle === 1'b1);

    // One beat for client 1, answered as soon as its burst leaves
    beat = {(AxiDataW / 32) {32'hc0de_0001}};
    req_valid = 4'b0010;
    req_addr = {Clients{40'h00_1234_5000}};
    req_beats = {Clients{16'd1}};
    cycles = 0;
    while (!(req_ready[1] === 1'b1) && cycles < 50) begin
      @(negedge clk);
      check_outputs();
      cycles++;
    end
    @(negedge clk);
    req_valid = '0;
    arready = 1'b1;
    cycles = 0;
    while (!(arvalid === 1'b1) && cycles < 50) begin
      @(negedge clk);
      check_outputs();
      cycles++;
    end
    check("read burst of client 1",
          arvalid === 1'b1 && arid === 2'd1 && arlen === 8'd0 && araddr === 40'h00_1234_5000);
    @(negedge clk);
    arready = 1'b0;
    rvalid = 1'b1;
    rid = 2'd1;
    rdata = beat;
    rlast = 1'b1;
    @(negedge clk);
    rvalid = 1'b0;
    rlast = 1'b0;
    rd_ready = 4'b0010;
    cycles = 0;
    while (!(rd_valid[1] === 1'b1) && cycles < 50) begin
      @(negedge clk);
      check_outputs();
      cycles++;
    end
    check("beat to client 1",
          rd_valid[1] === 1'b1 && rd_last[1] === 1'b1 &&
          rd_data[AxiDataW+:AxiDataW] === beat && rd_resp[3:2] === 2'b00);
    @(negedge clk);
    rd_ready = '0;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle at the end", idle === 1'b1);

    if (errors == 0) $display("PASS gls_reset.dma_read");
    else $display("FAIL gls_reset.dma_read: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
