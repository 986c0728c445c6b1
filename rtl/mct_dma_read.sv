// DMA read engine. Every client has its own splitter, ARID and share of the
// read data buffer, and a burst is only issued when its whole length fits in
// that share, so RREADY never has to drop. Beats are matched to bursts with a
// per-client list of issued bursts, because data of one ID returns in order.
module mct_dma_read
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic [DmaReadClients-1:0]                clients_dma_rd_req_valid,
    output logic [DmaReadClients-1:0]                dma_clients_rd_req_ready,
    input  logic [DmaReadClients-1:0][    AddrW-1:0] clients_dma_rd_req_addr,
    input  logic [DmaReadClients-1:0][DmaBeatsW-1:0] clients_dma_rd_req_beats,
    output logic [DmaReadClients-1:0]                dma_clients_rd_valid,
    input  logic [DmaReadClients-1:0]                clients_dma_rd_ready,
    output logic [DmaReadClients-1:0][ AxiDataW-1:0] dma_clients_rd_data,
    output logic [DmaReadClients-1:0]                dma_clients_rd_last,
    output logic [DmaReadClients-1:0][          1:0] dma_clients_rd_resp,
    output logic                                     idle,

    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [   AddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  localparam int unsigned Clients = DmaReadClients;
  localparam int unsigned ByteShift = $clog2(AxiDataW / 8);
  localparam int unsigned MaxOutstanding = 32;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned CreditW = 7;
  localparam int unsigned BufferW = AxiDataW + 3;
  localparam int unsigned InfoW = 5;
  localparam int unsigned ArW = AxiIdW + AddrW + 8;

  // Buffer beats per client; LLR and HARQ-in get most because they stream
  function automatic int unsigned share(int unsigned client);
    case (client)
      RdClientLlr, RdClientHarqIn: return 96;
      default: return 16;
    endcase
  endfunction

  logic [     Clients-1:0]              burst_valid;
  logic [     Clients-1:0][  AddrW-1:0] burst_addr;
  logic [     Clients-1:0][        4:0] burst_len;
  logic [     Clients-1:0]              burst_last;
  logic [     Clients-1:0]              splitter_idle;
  logic [     Clients-1:0]              info_full;
  logic [     Clients-1:0]              info_empty;
  logic [     Clients-1:0][  InfoW-1:0] info_head;
  logic [     Clients-1:0][        5:0] info_count;
  logic [     Clients-1:0]              info_pop;
  logic [     Clients-1:0][        3:0] beat_count;
  logic [     Clients-1:0]              buffer_wr_en;
  logic [     Clients-1:0]              buffer_empty;
  logic [     Clients-1:0][BufferW-1:0] buffer_out;
  logic [OutstandingW-1:0]              outstanding_q;

  logic [     Clients-1:0]              eligible;
  logic [     Clients-1:0]              grant;
  logic                                 ar_in_valid;
  logic                                 ar_in_ready;
  logic [         ArW-1:0]              ar_in_data;
  logic [         ArW-1:0]              ar_out_data;
  logic [      AxiIdW-1:0]              grant_id;

  logic                                 r_valid_s1;
  logic [      AxiIdW-1:0]              r_id_s1;
  logic [    AxiDataW-1:0]              r_data_s1;
  logic [             1:0]              r_resp_s1;
  logic                                 r_burst_end_s1;
  logic                                 r_req_end_s1;
  logic                                 rready_q;

  // Per-client splitters, burst lists and buffers
  for (genvar c = 0; c < Clients; c++) begin : g_client
    logic [             CreditW-1:0] credit_q;
    logic [             CreditW-1:0] credit_next;
    logic [                     3:0] beat_q;
    // At most MaxReadBursts bursts are outstanding, so the level's top bit stays clear
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(share(c) + 1)-1:0] info_level;
    /* verilator lint_on UNUSEDSIGNAL */

    mct_dma_splitter #(
        .ByteShift(ByteShift)
    ) u_splitter (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid  (clients_dma_rd_req_valid[c]),
        .req_ready  (dma_clients_rd_req_ready[c]),
        .req_addr   (clients_dma_rd_req_addr[c]),
        .req_beats  (clients_dma_rd_req_beats[c]),
        .burst_valid(burst_valid[c]),
        .burst_ready(grant[c]),
        .burst_addr (burst_addr[c]),
        .burst_len  (burst_len[c]),
        .burst_last (burst_last[c]),
        .idle       (splitter_idle[c])
    );

    mct_fifo #(
        .Depth(share(c)),
        .Width(InfoW)
    ) u_info (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (grant[c]),
        .push_data({burst_last[c], 4'(burst_len[c] - 5'd1)}),
        .pop      (info_pop[c]),
        .head_data(info_head[c]),
        .empty    (info_empty[c]),
        .full     (info_full[c]),
        .count    (info_level)
    );

    mct_dma_rd_buffer #(
        .Words(share(c)),
        .Width(BufferW)
    ) u_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .wr_en    (buffer_wr_en[c]),
        .wr_data  ({r_resp_s1, r_req_end_s1, r_data_s1}),
        .out_valid(dma_clients_rd_valid[c]),
        .out_ready(clients_dma_rd_ready[c]),
        .out_data (buffer_out[c]),
        .empty    (buffer_empty[c])
    );

    assign dma_clients_rd_resp[c] = buffer_out[c][AxiDataW+2:AxiDataW+1];
    assign dma_clients_rd_last[c] = buffer_out[c][AxiDataW];
    assign dma_clients_rd_data[c] = buffer_out[c][AxiDataW-1:0];

    // A burst needs its whole length in credits
    assign eligible[c] = burst_valid[c] && !info_full[c] && (credit_q >= CreditW'(burst_len[c]));

    // Credits come back as the client takes beats
    always_comb begin
      credit_next = credit_q;
      if (grant[c]) begin
        credit_next = credit_next - CreditW'(burst_len[c]);
      end
      if (dma_clients_rd_valid[c] && clients_dma_rd_ready[c]) begin
        credit_next = credit_next + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q <= CreditW'(share(c));
        beat_q   <= '0;
      end else begin
        credit_q <= credit_next;
        if (buffer_wr_en[c]) begin
          beat_q <= r_burst_end_s1 ? '0 : beat_q + 1'b1;
        end
      end
    end

    assign beat_count[c] = beat_q;
    assign info_count[c] = 6'(info_level);
    assign buffer_wr_en[c] = r_valid_s1 && (r_id_s1 == AxiIdW'(c));
    assign info_pop[c] = buffer_wr_en[c] && r_burst_end_s1;
  end

  // Address arbitration
  mct_dma_rr_arb #(
      .Requesters(Clients)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible & {Clients{ar_in_ready && (outstanding_q < OutstandingW'(MaxOutstanding))}}),
      .advance(1'b1),
      .grant(grant)
  );

  always_comb begin
    grant_id = '0;
    for (int c = 0; c < Clients; c++) begin
      if (grant[c]) begin
        grant_id = AxiIdW'(c);
      end
    end
  end

  assign ar_in_valid = (grant != '0);
  assign ar_in_data  = {grant_id, burst_addr[grant_id], 8'(burst_len[grant_id] - 5'd1)};

  mct_dma_slice #(
      .Width(ArW)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_in_valid),
      .in_ready (ar_in_ready),
      .in_data  (ar_in_data),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out_data)
  );

  assign {m_axi_arid, m_axi_araddr, m_axi_arlen} = ar_out_data;

  // Bursts are counted from grant to their last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_in_valid != (r_valid_s1 && r_burst_end_s1)) begin
      outstanding_q <= ar_in_valid ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // Read data capture; RREADY is high from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q   <= 1'b0;
      r_valid_s1 <= 1'b0;
    end else begin
      rready_q   <= 1'b1;
      r_valid_s1 <= m_axi_rvalid && rready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && rready_q) begin
      r_id_s1   <= m_axi_rid;
      r_data_s1 <= m_axi_rdata;
      r_resp_s1 <= m_axi_rresp;
    end
  end

  assign m_axi_rready = rready_q;

  // Burst and request ends come from our own beat count, not from RLAST
  assign r_burst_end_s1 = (beat_count[r_id_s1] == info_head[r_id_s1][3:0]);
  assign r_req_end_s1 = r_burst_end_s1 && info_head[r_id_s1][4];

  assign idle = (splitter_idle == '1) && (outstanding_q == '0) && (buffer_empty == '1) &&
      !m_axi_arvalid && !r_valid_s1;

  /* verilator lint_off UNUSEDSIGNAL */
  // RLAST and the list levels are only looked at by the bound checker
  logic unused_checked;
  assign unused_checked = ^{m_axi_rlast, info_empty, info_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
