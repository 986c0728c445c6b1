// AXI4 DMA master. Read and write engines run independently and only share
// the idle flag; every AXI output comes straight from a flop.
module mct_axi_dma
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW = 256
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic [DmaReadClients-1:0]                clients_dma_rd_req_valid,
    output logic [DmaReadClients-1:0]                dma_clients_rd_req_ready,
    input  logic [DmaReadClients-1:0][    AddrW-1:0] clients_dma_rd_req_addr,
    input  logic [DmaReadClients-1:0][DmaBeatsW-1:0] clients_dma_rd_req_beats,
    output logic [DmaReadClients-1:0]                dma_clients_rd_valid,
    input  logic [DmaReadClients-1:0]                clients_dma_rd_ready,
    output logic [DmaReadClients-1:0][ AxiDataW-1:0] dma_clients_rd_data,
    output logic [DmaReadClients-1:0]                dma_clients_rd_last,
    output logic [DmaReadClients-1:0][          1:0] dma_clients_rd_resp,

    // Write clients
    input  logic [DmaWriteClients-1:0]                 clients_dma_wr_req_valid,
    output logic [DmaWriteClients-1:0]                 dma_clients_wr_req_ready,
    input  logic [DmaWriteClients-1:0][     AddrW-1:0] clients_dma_wr_req_addr,
    input  logic [DmaWriteClients-1:0][ DmaBeatsW-1:0] clients_dma_wr_req_beats,
    input  logic [DmaWriteClients-1:0]                 clients_dma_wr_valid,
    output logic [DmaWriteClients-1:0]                 dma_clients_wr_ready,
    input  logic [DmaWriteClients-1:0][  AxiDataW-1:0] clients_dma_wr_data,
    input  logic [DmaWriteClients-1:0][AxiDataW/8-1:0] clients_dma_wr_strb,
    input  logic [DmaWriteClients-1:0]                 clients_dma_wr_last,
    output logic [DmaWriteClients-1:0]                 dma_clients_wr_rsp_valid,
    output logic [DmaWriteClients-1:0][           1:0] dma_clients_wr_rsp_resp,

    output logic dma_regs_idle,

    // AXI4 master
    output logic [    AxiIdW-1:0] m_axi_awid,
    output logic [     AddrW-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AxiDataW-1:0] m_axi_wdata,
    output logic [AxiDataW/8-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [    AxiIdW-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [    AxiIdW-1:0] m_axi_arid,
    output logic [     AddrW-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [    AxiIdW-1:0] m_axi_rid,
    input  logic [  AxiDataW-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  localparam logic [2:0] BeatSize = 3'($clog2(AxiDataW / 8));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  logic read_idle;
  logic write_idle;
  logic idle_q;

  mct_dma_read #(
      .AxiDataW(AxiDataW)
  ) u_read (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clients_dma_rd_req_valid(clients_dma_rd_req_valid),
      .dma_clients_rd_req_ready(dma_clients_rd_req_ready),
      .clients_dma_rd_req_addr (clients_dma_rd_req_addr),
      .clients_dma_rd_req_beats(clients_dma_rd_req_beats),
      .dma_clients_rd_valid    (dma_clients_rd_valid),
      .clients_dma_rd_ready    (clients_dma_rd_ready),
      .dma_clients_rd_data     (dma_clients_rd_data),
      .dma_clients_rd_last     (dma_clients_rd_last),
      .dma_clients_rd_resp     (dma_clients_rd_resp),
      .idle                    (read_idle),
      .m_axi_arid              (m_axi_arid),
      .m_axi_araddr            (m_axi_araddr),
      .m_axi_arlen             (m_axi_arlen),
      .m_axi_arvalid           (m_axi_arvalid),
      .m_axi_arready           (m_axi_arready),
      .m_axi_rid               (m_axi_rid),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready)
  );

  mct_dma_write #(
      .AxiDataW(AxiDataW)
  ) u_write (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clients_dma_wr_req_valid(clients_dma_wr_req_valid),
      .dma_clients_wr_req_ready(dma_clients_wr_req_ready),
      .clients_dma_wr_req_addr (clients_dma_wr_req_addr),
      .clients_dma_wr_req_beats(clients_dma_wr_req_beats),
      .clients_dma_wr_valid    (clients_dma_wr_valid),
      .dma_clients_wr_ready    (dma_clients_wr_ready),
      .clients_dma_wr_data     (clients_dma_wr_data),
      .clients_dma_wr_strb     (clients_dma_wr_strb),
      .clients_dma_wr_last     (clients_dma_wr_last),
      .dma_clients_wr_rsp_valid(dma_clients_wr_rsp_valid),
      .dma_clients_wr_rsp_resp (dma_clients_wr_rsp_resp),
      .idle                    (write_idle),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_awlen             (m_axi_awlen),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_wdata             (m_axi_wdata),
      .m_axi_wstrb             (m_axi_wstrb),
      .m_axi_wlast             (m_axi_wlast),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (m_axi_wready),
      .m_axi_bid               (m_axi_bid),
      .m_axi_bresp             (m_axi_bresp),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready)
  );

  // Fixed burst attributes
  assign m_axi_awid    = '0;
  assign m_axi_awsize  = BeatSize;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awcache = CacheModifiable;
  assign m_axi_awprot  = '0;
  assign m_axi_arsize  = BeatSize;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arcache = CacheModifiable;
  assign m_axi_arprot  = '0;

  // Idle only with no request waiting at any client
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= read_idle && write_idle && !(|clients_dma_rd_req_valid) &&
          !(|clients_dma_wr_req_valid);
    end
  end

  assign dma_regs_idle = idle_q;

endmodule
