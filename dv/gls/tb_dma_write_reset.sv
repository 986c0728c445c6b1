// Reset and X check of a mct_dma_write netlist in Icarus
`timescale 1ns / 10ps
module tb_dma_write_reset;

  parameter int AxiDataW = 256;
  localparam int StrbW = AxiDataW / 8;
  localparam int Clients = 4;
  localparam int AddrW = 40;
  localparam int BeatsW = 16;
  localparam int IdW = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Clients-1:0] req_valid = '0;
  logic [Clients*AddrW-1:0] req_addr = '0;
  logic [Clients*BeatsW-1:0] req_beats = '0;
  logic [Clients-1:0] wr_valid = '0;
  logic [Clients*AxiDataW-1:0] wr_data = '0;
  logic [Clients*StrbW-1:0] wr_strb = '0;
  logic [Clients-1:0] wr_last = '0;
  logic awready = 1'b0;
  logic wready = 1'b0;
  logic [IdW-1:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;

  wire [Clients-1:0] req_ready;
  wire [Clients-1:0] wr_ready;
  wire [Clients-1:0] rsp_valid;
  wire [Clients*2-1:0] rsp_resp;
  wire idle;
  wire [AddrW-1:0] awaddr;
  wire [7:0] awlen;
  wire awvalid;
  wire [AxiDataW-1:0] wdata;
  wire [StrbW-1:0] wstrb;
  wire wlast;
  wire wvalid;
  wire bready;

  int errors = 0;

  mct_dma_write dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clients_dma_wr_req_valid(req_valid),
      .dma_clients_wr_req_ready(req_ready),
      .clients_dma_wr_req_addr (req_addr),
      .clients_dma_wr_req_beats(req_beats),
      .clients_dma_wr_valid    (wr_valid),
      .dma_clients_wr_ready    (wr_ready),
      .clients_dma_wr_data     (wr_data),
      .clients_dma_wr_strb     (wr_strb),
      .clients_dma_wr_last     (wr_last),
      .dma_clients_wr_rsp_valid(rsp_valid),
      .dma_clients_wr_rsp_resp (rsp_resp),
      .idle                    (idle),
      .m_axi_awaddr            (awaddr),
      .m_axi_awlen             (awlen),
      .m_axi_awvalid           (awvalid),
      .m_axi_awready           (awready),
      .m_axi_wdata             (wdata),
      .m_axi_wstrb             (wstrb),
      .m_axi_wlast             (wlast),
      .m_axi_wvalid            (wvalid),
      .m_axi_wready            (wready),
      .m_axi_bid               (bid),
      .m_axi_bresp             (bresp),
      .m_axi_bvalid            (bvalid),
      .m_axi_bready            (bready)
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
    check("wr_ready known", !$isunknown(wr_ready));
    check("rsp_valid known", !$isunknown(rsp_valid));
    check("idle known", !$isunknown(idle));
    check("awvalid known", !$isunknown(awvalid));
    check("wvalid known", !$isunknown(wvalid));
    check("bready known", !$isunknown(bready));
  endtask

  initial begin
    logic [AxiDataW-1:0] beat;
    int cycles;
    logic aw_seen;
    logic w_seen;

    // Reset with the clock running
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle after reset", idle === 1'b1);

    // One beat from client 2, with the slave ready throughout
    beat = {(AxiDataW / 32) {32'hfeed_0002}};
    req_valid = 4'b0100;
    req_addr = {Clients{40'h00_0abc_d000}};
    req_beats = {Clients{16'd1}};
    wr_valid = 4'b0100;
    wr_data = {Clients{beat}};
    wr_strb = '1;
    wr_last = 4'b0100;
    awready = 1'b1;
    wready = 1'b1;
    aw_seen = 1'b0;
    w_seen = 1'b0;
    cycles = 0;
    while (!(aw_seen && w_seen) && cycles < 100) begin
      @(posedge clk);
      if (req_ready[2] === 1'b1) req_valid <= '0;
      if (wr_ready[2] === 1'b1) wr_valid <= '0;
      if (awvalid === 1'b1) begin
        aw_seen = 1'b1;
        check("write burst", awaddr === 40'h00_0abc_d000 && awlen === 8'd0);
      end
      if (wvalid === 1'b1) begin
        w_seen = 1'b1;
        check("write beat", wdata === beat && wstrb === '1 && wlast === 1'b1);
      end
      @(negedge clk);
      check_outputs();
      cycles++;
    end
    check("burst and beat issued", aw_seen && w_seen);
    awready = 1'b0;
    wready = 1'b0;

    // The response goes back to client 2
    bvalid = 1'b1;
    bid = '0;
    bresp = 2'b00;
    cycles = 0;
    while (!(bready === 1'b1) && cycles < 50) begin
      @(negedge clk);
      cycles++;
    end
    @(negedge clk);
    bvalid = 1'b0;
    cycles = 0;
    while (!(rsp_valid[2] === 1'b1) && cycles < 50) begin
      @(negedge clk);
      check_outputs();
      cycles++;
    end
    check("response to client 2", rsp_valid === 4'b0100 && rsp_resp[5:4] === 2'b00);
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    check("idle at the end", idle === 1'b1);

    if (errors == 0) $display("PASS gls_reset.dma_write");
    else $display("FAIL gls_reset.dma_write: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
