// Sub-block interleaver matrices of the three streams, in flops
//
// Stream s keeps y_s in rows of 32 columns. Stream 2 is stored one position
// lower, so that column C of it already holds the values that v2 takes from
// column C + 1 of the LTE matrix. The copy from the staging RAM writes one
// whole row of every stream a cycle, and a read returns one whole column of
// every stream.
module mct_enc_matrix
  import mct_pkg::*;
  import mct_enc_pkg::*;
(
    input  logic                               clk,
    input  logic                               row_wr_valid,
    input  logic [RowsW-1:0]                   row_wr_row,
    input  logic [      2:0][SubblockCols-1:0] row_wr_data,
    input  logic [ ColW-1:0]                   rd_col,
    output logic [      2:0][     RowsMax-1:0] rd_data
);

  logic [2:0][RowsMax-1:0][SubblockCols-1:0] y_q;

  for (genvar r = 0; r < RowsMax; r++) begin : g_row
    always_ff @(posedge clk) begin
      if (row_wr_valid && row_wr_row == RowsW'(r)) begin
        for (int stream = 0; stream < 3; stream++) begin
          y_q[stream][r] <= row_wr_data[stream];
        end
      end
    end
  end

  // Column read
  always_comb begin
    for (int stream = 0; stream < 3; stream++) begin
      for (int r = 0; r < RowsMax; r++) begin
        rd_data[stream][r] = y_q[stream][r][rd_col];
      end
    end
  end

endmodule
