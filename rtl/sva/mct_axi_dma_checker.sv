// Protocol checks on the DMA master's AXI port and client interfaces
module mct_axi_dma_checker
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW = 256
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [ DmaReadClients-1:0]                clients_dma_rd_req_valid,
    input logic [ DmaReadClients-1:0]                dma_clients_rd_req_ready,
    input logic [ DmaReadClients-1:0][    AddrW-1:0] clients_dma_rd_req_addr,
    input logic [ DmaReadClients-1:0][DmaBeatsW-1:0] clients_dma_rd_req_beats,
    input logic [ DmaReadClients-1:0]                dma_clients_rd_valid,
    input logic [ DmaReadClients-1:0]                clients_dma_rd_ready,
    input logic [ DmaReadClients-1:0][ AxiDataW-1:0] dma_clients_rd_data,
    input logic [ DmaReadClients-1:0]                dma_clients_rd_last,
    input logic [DmaWriteClients-1:0]                clients_dma_wr_req_valid,
    input logic [DmaWriteClients-1:0]                dma_clients_wr_req_ready,
    input logic [DmaWriteClients-1:0][DmaBeatsW-1:0] clients_dma_wr_req_beats,
    input logic [DmaWriteClients-1:0]                clients_dma_wr_valid,
    input logic [DmaWriteClients-1:0]                dma_clients_wr_ready,
    input logic [DmaWriteClients-1:0]                clients_dma_wr_last,
    input logic [DmaWriteClients-1:0]                dma_clients_wr_rsp_valid,
    input logic [ DmaReadClients-1:0][          1:0] dma_clients_rd_resp,
    input logic [DmaWriteClients-1:0][          1:0] dma_clients_wr_rsp_resp,
    input logic [         AxiIdW-1:0]                m_axi_awid,
    input logic [          AddrW-1:0]                m_axi_awaddr,
    input logic [                7:0]                m_axi_awlen,
    input logic                                      m_axi_awvalid,
    input logic                                      m_axi_awready,
    input logic [       AxiDataW-1:0]                m_axi_wdata,
    input logic [     AxiDataW/8-1:0]                m_axi_wstrb,
    input logic                                      m_axi_wlast,
    input logic                                      m_axi_wvalid,
    input logic                                      m_axi_wready,
    input logic                                      m_axi_bvalid,
    input logic                                      m_axi_bready,
    input logic [         AxiIdW-1:0]                m_axi_arid,
    input logic [          AddrW-1:0]                m_axi_araddr,
    input logic [                7:0]                m_axi_arlen,
    input logic                                      m_axi_arvalid,
    input logic                                      m_axi_arready,
    input logic                                      m_axi_rlast,
    input logic                                      m_axi_rvalid,
    input logic                                      m_axi_rready
);

  localparam int unsigned ByteShift = $clog2(AxiDataW / 8);
  localparam int unsigned MaxReadBursts = 32;
  localparam int unsigned PageBeats = 4096 >> ByteShift;

  logic [                6:0]       reads_q;
  logic                             checks_on_q;
  logic [ DmaReadClients-1:0][15:0] read_requests_q;
  logic [DmaWriteClients-1:0][15:0] write_requests_q;

  // Outstanding read bursts at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q    <= '0;
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
      reads_q <= reads_q + 7'(m_axi_arvalid && m_axi_arready) -
          7'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // Requests still waiting for their last beat or response
  for (genvar c = 0; c < DmaReadClients; c++) begin : g_read_client
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_requests_q[c] <= '0;
      end else begin
        read_requests_q[c] <= read_requests_q[c] +
            16'(clients_dma_rd_req_valid[c] && dma_clients_rd_req_ready[c]) -
            16'(dma_clients_rd_valid[c] && clients_dma_rd_ready[c] && dma_clients_rd_last[c]);
      end
    end

    a_rd_req_beats :
    assert property (@(posedge clk) disable iff (!checks_on_q)
        clients_dma_rd_req_valid[c] |-> clients_dma_rd_req_beats[c] != '0);
    a_rd_req_aligned :
    assert property (@(posedge clk) disable iff (!checks_on_q)
        clients_dma_rd_req_valid[c] |-> clients_dma_rd_req_addr[c][ByteShift-1:0] == '0);
    a_rd_data_stable :
    assert property (@(posedge clk) disable iff (!checks_on_q)
        dma_clients_rd_valid[c] && !clients_dma_rd_ready[c] |=>
        dma_clients_rd_valid[c] && $stable(
        dma_clients_rd_data[c]
    ) && $stable(
        dma_clients_rd_last[c]
    ));
    a_rd_beat_requested :
    assert property (@(posedge clk) disable iff (!checks_on_q)
        dma_clients_rd_valid[c] |-> read_requests_q[c] != '0);
  end

  for (genvar c = 0; c < DmaWriteClients; c++) begin : g_write_client
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_requests_q[c] <= '0;
      end else begin
        write_requests_q[c] <= write_requests_q[c] +
            16'(clients_dma_wr_req_valid[c] && dma_clients_wr_req_ready[c]) -
            16'(dma_clients_wr_rsp_valid[c]);
      end
    end

    a_wr_req_beats :
    assert property (@(posedge clk) disable iff (!checks_on_q)
        clients_dma_wr_req_valid[c] |-> clients_dma_wr_req_beats[c] != '0);
    a_wr_rsp_requested :
    assert property (@(posedge clk) disable iff (!checks_on_q)
        dma_clients_wr_rsp_valid[c] |-> write_requests_q[c] != '0);
    a_wr_taken_requested :
    assert property (@(posedge clk) disable iff (!checks_on_q)
        clients_dma_wr_valid[c] && dma_clients_wr_ready[c] |-> write_requests_q[c] != '0);
  end

  // Valid held until ready, payload stable meanwhile
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Burst shape
  a_ar_len :
  assert property (@(posedge clk) disable iff (!checks_on_q) m_axi_arvalid |-> m_axi_arlen < 8'd16);
  a_aw_len :
  assert property (@(posedge clk) disable iff (!checks_on_q) m_axi_awvalid |-> m_axi_awlen < 8'd16);
  a_ar_page :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:ByteShift]) + 32'(m_axi_arlen) < PageBeats);
  a_aw_page :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      m_axi_awvalid |-> 32'(m_axi_awaddr[11:ByteShift]) + 32'(m_axi_awlen) < PageBeats);
  a_awid_zero :
  assert property (@(posedge clk) disable iff (!checks_on_q) m_axi_awvalid |-> m_axi_awid == '0);

  // Read limits and ready levels
  a_read_limit :
  assert property (@(posedge clk) disable iff (!checks_on_q) reads_q <= 7'(MaxReadBursts));
  a_rready_high :
  assert property (@(posedge clk) disable iff (!checks_on_q) m_axi_rready && m_axi_bready);

  // Outputs quiet in reset; sampled on the clock, because an immediate check on the
  // reset edge races the asynchronous reset of the flops it looks at
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  // Error responses per client
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  logic [ DmaReadClients-1:0][1:0] read_error;
  logic [DmaWriteClients-1:0][1:0] write_error;

  for (genvar c = 0; c < DmaReadClients; c++) begin : g_read_error
    assign read_error[c][0] = dma_clients_rd_valid[c] && clients_dma_rd_ready[c] &&
        (dma_clients_rd_resp[c] == RespSlvErr);
    assign read_error[c][1] = dma_clients_rd_valid[c] && clients_dma_rd_ready[c] &&
        (dma_clients_rd_resp[c] == RespDecErr);
  end

  for (genvar c = 0; c < DmaWriteClients; c++) begin : g_write_error
    assign write_error[c][0] = dma_clients_wr_rsp_valid[c] &&
        (dma_clients_wr_rsp_resp[c] == RespSlvErr);
    assign write_error[c][1] = dma_clients_wr_rsp_valid[c] &&
        (dma_clients_wr_rsp_resp[c] == RespDecErr);
  end

  desc_read_slverr :
  cover property (@(posedge clk) read_error[RdClientDesc][0]);
  desc_read_decerr :
  cover property (@(posedge clk) read_error[RdClientDesc][1]);
  llr_read_slverr :
  cover property (@(posedge clk) read_error[RdClientLlr][0]);
  llr_read_decerr :
  cover property (@(posedge clk) read_error[RdClientLlr][1]);
  harq_in_read_slverr :
  cover property (@(posedge clk) read_error[RdClientHarqIn][0]);
  harq_in_read_decerr :
  cover property (@(posedge clk) read_error[RdClientHarqIn][1]);
  enc_in_read_slverr :
  cover property (@(posedge clk) read_error[RdClientEncIn][0]);
  enc_in_read_decerr :
  cover property (@(posedge clk) read_error[RdClientEncIn][1]);
  harq_out_write_slverr :
  cover property (@(posedge clk) write_error[WrClientHarqOut][0]);
  harq_out_write_decerr :
  cover property (@(posedge clk) write_error[WrClientHarqOut][1]);
  dec_out_write_slverr :
  cover property (@(posedge clk) write_error[WrClientDecOut][0]);
  dec_out_write_decerr :
  cover property (@(posedge clk) write_error[WrClientDecOut][1]);
  enc_out_write_slverr :
  cover property (@(posedge clk) write_error[WrClientEncOut][0]);
  enc_out_write_decerr :
  cover property (@(posedge clk) write_error[WrClientEncOut][1]);
  cpl_write_slverr :
  cover property (@(posedge clk) write_error[WrClientCpl][0]);
  cpl_write_decerr :
  cover property (@(posedge clk) write_error[WrClientCpl][1]);

  /* verilator lint_off UNUSEDSIGNAL */
  // Kept in the port list so the bind can connect by name
  logic unused_ports;
  assign unused_ports = ^{clients_dma_wr_last, m_axi_bvalid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind mct_axi_dma mct_axi_dma_checker #(.AxiDataW(AxiDataW)) u_checker (.*);
