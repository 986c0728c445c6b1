// Deinterleave stream for the gate-level run: streams 0 and 1 from the netlist,
// stream 2 (with the carried column) from RTL
module mct_rr_deint_stream
  import mct_pkg::*;
#(
    parameter  int unsigned NumSiso = 16,
    parameter  int unsigned Stream  = 0,
    localparam int unsigned SisoW   = (NumSiso > 1) ? $clog2(NumSiso) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                               data_valid,
    input logic [SubblockCols-1:0][      4:0] sel,
    input logic [SubblockCols-1:0][SoftW-1:0] rd_data,
    input logic                               db,
    input logic [SubblockCols-1:0][SoftW-1:0] db_row,

    input  logic       start,
    input  logic       row_pop,
    output logic       row_empty,
    output logic [1:0] row_count,

    input  logic                                       chunk_fire,
    input  logic [          4:0]                       col,
    input  logic [2*NumSiso-1:0]                       filler,
    input  logic [  NumSiso-1:0][  SisoW-1:0]          bank_lane,
    output logic [          1:0][NumSiso-1:0][ChW-1:0] wr_data,
    output logic [          3:0][    ChW-1:0]          tail
);

  if (Stream < 2) begin : g_gate
    mct_rr_deint_stream_gate u_stream (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_valid(data_valid),
        .sel       (sel),
        .rd_data   (rd_data),
        .db        (db),
        .db_row    (db_row),
        .start     (start),
        .row_pop   (row_pop),
        .row_empty (row_empty),
        .row_count (row_count),
        .chunk_fire(chunk_fire),
        .col       (col),
        .filler    (filler),
        .bank_lane (bank_lane),
        .wr_data   (wr_data),
        .tail      (tail)
    );
  end else begin : g_rtl
    mct_rr_deint_stream_rtl #(
        .NumSiso(NumSiso),
        .Stream (Stream)
    ) u_stream (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_valid(data_valid),
        .sel       (sel),
        .rd_data   (rd_data),
        .db        (db),
        .db_row    (db_row),
        .start     (start),
        .row_pop   (row_pop),
        .row_empty (row_empty),
        .row_count (row_count),
        .chunk_fire(chunk_fire),
        .col       (col),
        .filler    (filler),
        .bank_lane (bank_lane),
        .wr_data   (wr_data),
        .tail      (tail)
    );
  end

endmodule
