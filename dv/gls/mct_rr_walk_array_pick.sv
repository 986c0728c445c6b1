// Walk array for the gate-level run: array 0 from the netlist, arrays 1 and 2 from RTL
module mct_rr_walk_array
  import mct_pkg::*;
  import mct_rr_pkg::*;
#(
    parameter int unsigned AxiDataW = 256,
    parameter int unsigned BufAddrW = 8,
    parameter int unsigned Array    = 0
) (
    input logic clk,
    input logic rst_n,

    input logic kill,

    input logic                                  s5_valid,
    input walk_tag_t                             s5_tag,
    input logic      [AxiDataW/8-1:0]            s5_group,
    input logic      [AxiDataW/8-1:0]            s5_consume,
    input logic      [AxiDataW/8-1:0][SoftW-1:0] s5_llr,
    input logic      [AxiDataW/8-1:0][SoftW-1:0] s5_init,

    input logic s6_valid,
    input logic s6_first,

    output logic [SubblockCols-1:0] bank_wr,
    output logic [SubblockCols-1:0] bank_rd,

    output logic [SubblockCols-1:0]               buf_rd_en,
    output logic [SubblockCols-1:0][BufAddrW-1:0] buf_rd_addr,
    input  logic [SubblockCols-1:0][   SoftW-1:0] buf_rd_data,
    output logic [SubblockCols-1:0]               buf_wr_en,
    output logic [SubblockCols-1:0][BufAddrW-1:0] buf_wr_addr,
    output logic [SubblockCols-1:0][   SoftW-1:0] buf_wr_data
);

  if (Array == 0) begin : g_gate
    mct_rr_walk_array_gate u_array (
        .clk        (clk),
        .rst_n      (rst_n),
        .kill       (kill),
        .s5_valid   (s5_valid),
        .s5_tag     (s5_tag),
        .s5_group   (s5_group),
        .s5_consume (s5_consume),
        .s5_llr     (s5_llr),
        .s5_init    (s5_init),
        .s6_valid   (s6_valid),
        .s6_first   (s6_first),
        .bank_wr    (bank_wr),
        .bank_rd    (bank_rd),
        .buf_rd_en  (buf_rd_en),
        .buf_rd_addr(buf_rd_addr),
        .buf_rd_data(buf_rd_data),
        .buf_wr_en  (buf_wr_en),
        .buf_wr_addr(buf_wr_addr),
        .buf_wr_data(buf_wr_data)
    );
  end else begin : g_rtl
    mct_rr_walk_array_rtl #(
        .AxiDataW(AxiDataW),
        .BufAddrW(BufAddrW),
        .Array   (Array)
    ) u_array (
        .clk        (clk),
        .rst_n      (rst_n),
        .kill       (kill),
        .s5_valid   (s5_valid),
        .s5_tag     (s5_tag),
        .s5_group   (s5_group),
        .s5_consume (s5_consume),
        .s5_llr     (s5_llr),
        .s5_init    (s5_init),
        .s6_valid   (s6_valid),
        .s6_first   (s6_first),
        .bank_wr    (bank_wr),
        .bank_rd    (bank_rd),
        .buf_rd_en  (buf_rd_en),
        .buf_rd_addr(buf_rd_addr),
        .buf_rd_data(buf_rd_data),
        .buf_wr_en  (buf_wr_en),
        .buf_wr_addr(buf_wr_addr),
        .buf_wr_data(buf_wr_data)
    );
  end

endmodule
