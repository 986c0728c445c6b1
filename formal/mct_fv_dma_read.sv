// Proof and simulation harness for the read credits of mct_dma_read
module mct_fv_dma_read
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW = 32
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  localparam int unsigned Clients = DmaReadClients;
  localparam int unsigned ByteShift = $clog2(AxiDataW / 8);
  localparam int unsigned SlaveDepth = 4;
  localparam int unsigned CreditW = 7;
  localparam int unsigned OwedW = 8;

  function automatic int unsigned share(int unsigned client);
    case (client)
      RdClientLlr, RdClientHarqIn: return 96;
      default: return 16;
    endcase
  endfunction

  logic [ Clients-1:0]                req_valid;
  logic [ Clients-1:0]                req_ready;
  logic [ Clients-1:0][    AddrW-1:0] req_addr;
  logic [ Clients-1:0][DmaBeatsW-1:0] req_beats;
  logic [ Clients-1:0]                rd_valid;
  logic [ Clients-1:0]                rd_ready;
  logic [ Clients-1:0][ AxiDataW-1:0] rd_data;
  logic [ Clients-1:0]                rd_last;
  logic [ Clients-1:0][          1:0] rd_resp;
  logic                               idle;

  logic [  AxiIdW-1:0]                arid;
  logic [   AddrW-1:0]                araddr;
  logic [         7:0]                arlen;
  logic                               arvalid;
  logic                               arready;
  logic [  AxiIdW-1:0]                rid;
  logic [AxiDataW-1:0]                rdata;
  logic                               rlast;
  logic                               rvalid;
  logic                               rready;

  // Short requests near page ends, clients taking data at random
  for (genvar c = 0; c < Clients; c++) begin : g_client_stimulus
    assign req_valid[c] = stim[c];
    assign req_addr[c]  = AddrW'({stim[16+:12], ByteShift'(0)});
    assign req_beats[c] = DmaBeatsW'(stim[28+:6]);
    assign rd_ready[c]  = stim[4+c] || stim[40+c];
  end

  mct_dma_read #(
      .AxiDataW(AxiDataW)
  ) u_read (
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
      .m_axi_rresp             (2'b00),
      .m_axi_rlast             (rlast),
      .m_axi_rvalid            (rvalid),
      .m_axi_rready            (rready)
  );

  // Memory side: bursts answered in address order, beats at random
  logic [          SlaveDepth-1:0][AxiIdW-1:0] slave_id_q;
  logic [          SlaveDepth-1:0][       7:0] slave_len_q;
  logic [$clog2(SlaveDepth+1)-1:0]             slave_count_q;
  logic [                     7:0]             slave_beat_q;
  logic                                        ar_take;
  logic                                        r_give;

  assign arready = (slave_count_q != SlaveDepth) && stim[36];
  assign ar_take = arvalid && arready;
  assign rvalid = (slave_count_q != '0) && stim[37];
  assign rid = slave_id_q[0];
  assign rlast = (slave_beat_q == slave_len_q[0]);
  assign rdata = AxiDataW'(slave_beat_q);
  assign r_give = rvalid && rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_count_q <= '0;
      slave_beat_q  <= '0;
    end else begin
      if (r_give) begin
        slave_beat_q <= rlast ? '0 : slave_beat_q + 1'b1;
      end
      if (r_give && rlast) begin
        for (int entry = 0; entry < SlaveDepth - 1; entry++) begin
          slave_id_q[entry]  <= slave_id_q[entry+1];
          slave_len_q[entry] <= slave_len_q[entry+1];
        end
      end
      if (ar_take) begin
        slave_id_q[slave_count_q-(r_give&&rlast)]  <= arid;
        slave_len_q[slave_count_q-(r_give&&rlast)] <= arlen;
      end
      slave_count_q <= slave_count_q + ar_take - (r_give && rlast);
    end
  end

  // Beats granted and not yet taken by each client
  logic [Clients-1:0] credit_ok;
  logic [Clients-1:0] balance_ok;

  for (genvar c = 0; c < Clients; c++) begin : g_credit
    logic [  OwedW-1:0] owed_q;
    logic [CreditW-1:0] credit;

    assign credit = u_read.g_client[c].credit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q <= '0;
      end else begin
        owed_q <= owed_q + (u_read.grant[c] ? OwedW'(u_read.burst_len[c]) : '0) -
            OwedW'(rd_valid[c] && rd_ready[c]);
      end
    end

    assign credit_ok[c]  = credit <= CreditW'(share(c));
    assign balance_ok[c] = OwedW'(credit) + owed_q == OwedW'(share(c));
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  // Helper invariants, so that k-induction closes. Every beat a client is owed
  // sits in exactly one place: an AR slice entry, a burst the memory still
  // answers, the R capture register or the client's buffer. Sums are 16 bits
  // wide so that no unreachable state can make them wrap.
  localparam int unsigned SumW = 16;

  logic                          ar_out_valid;
  logic                          ar_skid_valid;
  logic [ AxiIdW-1:0]            ar_out_id;
  logic [ AxiIdW-1:0]            ar_skid_id;
  logic [        7:0]            ar_out_len;
  logic [        7:0]            ar_skid_len;
  logic                          r_capture_valid;
  logic [ AxiIdW-1:0]            r_capture_id;
  logic [Clients-1:0][SumW-1:0]  in_flight;
  logic [Clients-1:0]            flight_ok;
  logic [Clients-1:0]            stage_ok;
  logic [Clients-1:0]            splitter_ok;
  logic                          slave_ok;

  assign ar_out_valid = u_read.u_ar_slice.out_valid_q;
  assign ar_skid_valid = u_read.u_ar_slice.skid_valid_q;
  assign {ar_out_id, ar_out_len} = {
    u_read.u_ar_slice.out_data_q[AddrW+8+:AxiIdW], u_read.u_ar_slice.out_data_q[7:0]
  };
  assign {ar_skid_id, ar_skid_len} = {
    u_read.u_ar_slice.skid_data_q[AddrW+8+:AxiIdW], u_read.u_ar_slice.skid_data_q[7:0]
  };
  assign r_capture_valid = u_read.r_valid_s1;
  assign r_capture_id = u_read.r_id_s1;

  for (genvar c = 0; c < Clients; c++) begin : g_helper
    logic [     SumW-1:0] buffered;
    logic [     SumW-1:0] at_memory;
    logic [     SumW-1:0] at_slice;
    logic                 busy;
    logic [DmaBeatsW-1:0] remaining;
    logic [          4:0] len;

    assign buffered = SumW'(u_read.g_client[c].u_buffer.ram_count_q) +
        SumW'(u_read.g_client[c].u_buffer.rd_pending_q) +
        SumW'(u_read.g_client[c].u_buffer.stage_count);

    always_comb begin
      at_memory = '0;
      for (int entry = 0; entry < SlaveDepth; entry++) begin
        if (entry < int'(slave_count_q) && slave_id_q[entry] == AxiIdW'(c)) begin
          at_memory = at_memory + SumW'(slave_len_q[entry]) + 1'b1;
        end
      end
      if (slave_count_q != '0 && slave_id_q[0] == AxiIdW'(c)) begin
        at_memory = at_memory - SumW'(slave_beat_q);
      end
    end

    assign at_slice = ((ar_out_valid && ar_out_id == AxiIdW'(c)) ? SumW'(ar_out_len) + 1'b1 : '0) +
        ((ar_skid_valid && ar_skid_id == AxiIdW'(c)) ? SumW'(ar_skid_len) + 1'b1 : '0);

    assign in_flight[c] = buffered + at_memory + at_slice +
        SumW'(r_capture_valid && r_capture_id == AxiIdW'(c));
    assign flight_ok[c] = SumW'(g_credit[c].owed_q) == in_flight[c];

    assign stage_ok[c] = 3'(u_read.g_client[c].u_buffer.stage_count) +
        3'(u_read.g_client[c].u_buffer.rd_pending_q) <= 3'd3;

    assign busy = u_read.g_client[c].u_splitter.busy_q;
    assign remaining = u_read.g_client[c].u_splitter.remaining_q;
    assign len = u_read.g_client[c].u_splitter.burst_len_q;
    assign splitter_ok[c] = (!busy || remaining != '0) &&
        (!u_read.g_client[c].u_splitter.burst_valid_q || (len != '0 && len <= 5'd16));
  end

  assign slave_ok = slave_count_q <= SlaveDepth &&
      (slave_count_q == '0 ? slave_beat_q == '0 : slave_beat_q <= slave_len_q[0]);

  h_flight :
  assert property (@(posedge clk) !rst_n || flight_ok == '1);
  h_stage :
  assert property (@(posedge clk) !rst_n || stage_ok == '1);
  h_splitter :
  assert property (@(posedge clk) !rst_n || splitter_ok == '1);
  h_slave :
  assert property (@(posedge clk) !rst_n || slave_ok);

  a_credit :
  assert property (@(posedge clk) !rst_n || credit_ok == '1);
  a_balance :
  assert property (@(posedge clk) !rst_n || balance_ok == '1);
`else
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ok == '1);
  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n) balance_ok == '1);
`endif

endmodule
