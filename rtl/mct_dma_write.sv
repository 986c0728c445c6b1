// DMA write engine. Client requests are split into bursts that share AWID 0,
// so W beats follow the AW issue order and B responses come back in that
// order. Two small lists of issued bursts steer the W beats and map each B
// response back to its client and request.
module mct_dma_write
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW = 256
) (
    input logic clk,
    input logic rst_n,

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
    output logic                                       idle,

    output logic [     AddrW-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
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
    output logic                  m_axi_bready
);

  localparam int unsigned Clients = DmaWriteClients;
  localparam int unsigned ClientW = $clog2(Clients);
  localparam int unsigned StrbW = AxiDataW / 8;
  localparam int unsigned ByteShift = $clog2(StrbW);
  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned AwW = AddrW + 8;
  localparam int unsigned WW = AxiDataW + StrbW + 1;
  localparam int unsigned WOrderW = ClientW + 4;
  localparam int unsigned BOrderW = ClientW + 1;

  logic [Clients-1:0]            burst_valid;
  logic [Clients-1:0][AddrW-1:0] burst_addr;
  logic [Clients-1:0][      4:0] burst_len;
  logic [Clients-1:0]            burst_last;
  logic [Clients-1:0]            splitter_idle;
  logic [Clients-1:0]            grant;
  logic [ClientW-1:0]            grant_client;
  logic                          issue;

  logic                          aw_in_ready;
  logic [    AwW-1:0]            aw_out_data;

  logic                          worder_empty;
  logic                          worder_full;
  logic [WOrderW-1:0]            worder_head;
  logic [        4:0]            worder_count;
  logic [        4:0]            border_count;
  logic [ClientW-1:0]            w_client;
  logic [        3:0]            w_last_beat;
  logic [        3:0]            w_beat_q;
  logic                          w_in_valid;
  logic                          w_in_ready;
  logic                          w_take;
  logic                          w_burst_end;
  logic [     WW-1:0]            w_out_data;

  logic                          border_empty;
  logic                          border_full;
  logic [BOrderW-1:0]            border_head;
  logic [ClientW-1:0]            b_client;
  logic                          b_req_end;
  logic                          bready_q;
  logic                          b_valid_s1;
  logic [        1:0]            b_resp_s1;
  logic [Clients-1:0][      1:0] worst_q;
  logic [Clients-1:0]            rsp_valid_q;
  logic [Clients-1:0][      1:0] rsp_resp_q;

  // Splitters
  for (genvar c = 0; c < Clients; c++) begin : g_client
    mct_dma_splitter #(
        .ByteShift(ByteShift)
    ) u_splitter (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid  (clients_dma_wr_req_valid[c]),
        .req_ready  (dma_clients_wr_req_ready[c]),
        .req_addr   (clients_dma_wr_req_addr[c]),
        .req_beats  (clients_dma_wr_req_beats[c]),
        .burst_valid(burst_valid[c]),
        .burst_ready(grant[c]),
        .burst_addr (burst_addr[c]),
        .burst_len  (burst_len[c]),
        .burst_last (burst_last[c]),
        .idle       (splitter_idle[c])
    );
  end

  // Address arbitration
  mct_dma_rr_arb #(
      .Requesters(Clients)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(burst_valid & {Clients{aw_in_ready && !worder_full && !border_full}}),
      .advance(1'b1),
      .grant  (grant)
  );

  always_comb begin
    grant_client = '0;
    for (int c = 0; c < Clients; c++) begin
      if (grant[c]) begin
        grant_client = ClientW'(c);
      end
    end
  end

  assign issue = (grant != '0);

  mct_dma_slice #(
      .Width(AwW)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (aw_in_ready),
      .in_data  ({burst_addr[grant_client], 8'(burst_len[grant_client] - 5'd1)}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out_data)
  );

  assign {m_axi_awaddr, m_axi_awlen} = aw_out_data;

  // Issued bursts, in order, for the W and B channels
  mct_fifo #(
      .Depth(MaxOutstanding),
      .Width(WOrderW)
  ) u_worder (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue),
      .push_data({grant_client, 4'(burst_len[grant_client] - 5'd1)}),
      .pop      (w_take && w_burst_end),
      .head_data(worder_head),
      .empty    (worder_empty),
      .full     (worder_full),
      .count    (worder_count)
  );

  mct_fifo #(
      .Depth(MaxOutstanding),
      .Width(BOrderW)
  ) u_border (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue),
      .push_data({grant_client, burst_last[grant_client]}),
      .pop      (b_valid_s1),
      .head_data(border_head),
      .empty    (border_empty),
      .full     (border_full),
      .count    (border_count)
  );

  // Write data from the client whose burst is oldest
  assign {w_client, w_last_beat} = worder_head;
  assign w_burst_end = (w_beat_q == w_last_beat);
  assign w_in_valid = !worder_empty && clients_dma_wr_valid[w_client];
  assign w_take = w_in_valid && w_in_ready;

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      dma_clients_wr_ready[c] = !worder_empty && (w_client == ClientW'(c)) && w_in_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_burst_end ? '0 : w_beat_q + 1'b1;
    end
  end

  mct_dma_slice #(
      .Width(WW)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  ({clients_dma_wr_data[w_client], clients_dma_wr_strb[w_client], w_burst_end}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out_data)
  );

  assign {m_axi_wdata, m_axi_wstrb, m_axi_wlast} = w_out_data;

  // Write responses; BREADY is high from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q   <= 1'b0;
      b_valid_s1 <= 1'b0;
    end else begin
      bready_q   <= 1'b1;
      b_valid_s1 <= m_axi_bvalid && bready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && bready_q) begin
      b_resp_s1 <= m_axi_bresp;
    end
  end

  assign m_axi_bready = bready_q;
  assign {b_client, b_req_end} = border_head;

  // The worst response of a request is the largest code (DECERR over SLVERR over OKAY)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_q     <= '0;
      rsp_valid_q <= '0;
      rsp_resp_q  <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (b_valid_s1) begin
        if (b_req_end) begin
          worst_q[b_client]     <= '0;
          rsp_valid_q[b_client] <= 1'b1;
          rsp_resp_q[b_client]  <= (b_resp_s1 > worst_q[b_client]) ? b_resp_s1 : worst_q[b_client];
        end else if (b_resp_s1 > worst_q[b_client]) begin
          worst_q[b_client] <= b_resp_s1;
        end
      end
    end
  end

  assign dma_clients_wr_rsp_valid = rsp_valid_q;
  assign dma_clients_wr_rsp_resp = rsp_resp_q;

  assign idle = (splitter_idle == '1) && worder_empty && border_empty && !m_axi_awvalid &&
      !m_axi_wvalid && !b_valid_s1;

  /* verilator lint_off UNUSEDSIGNAL */
  // BID is always 0, and the client's last flag and list levels are only
  // looked at by the bound checker
  logic unused_checked;
  assign unused_checked = ^{m_axi_bid, clients_dma_wr_last, worder_count, border_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
