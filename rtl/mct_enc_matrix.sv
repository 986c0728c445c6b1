// Sub-block interleaver matrices of the three streams, in flops
//
// Stream s keeps y_s in rows of 32 columns. Stream 2 is stored one position
// lower, so that column C of it already holds the values that v2 takes from
// column C + 1 of the LTE matrix. A write puts up to eight values from a base
// position that may run into the next row, and a read returns one whole column
// of every stream.
module mct_enc_matrix
  import mct_pkg::*;
  import mct_enc_pkg::*;
(
    input  logic                                clk,
    input  enc_mat_wr_t                         mat_wr,
    input  logic        [ColW-1:0]              rd_col,
    output logic        [     2:0][RowsMax-1:0] rd_data
);

  localparam int unsigned WindowW = 2 * SubblockCols;

  logic [2:0][RowsMax-1:0][SubblockCols-1:0] y_q;

  // Write window over the base row and the row after it
  logic [2:0][WindowW-1:0] window_en;
  logic [2:0][WindowW-1:0] window_data;
  logic [2:0][RowsW-1:0] row;
  logic [2:0][RowsW-1:0] row_next;

  always_comb begin
    for (int stream = 0; stream < 3; stream++) begin
      int side;
      side = (stream == 2) ? 1 : 0;
      window_en[stream] = WindowW'(mat_wr.mask) << mat_wr.col[side];
      window_data[stream] = WindowW'(mat_wr.data[stream]) << mat_wr.col[side];
      row[stream] = mat_wr.row[side];
      row_next[stream] = mat_wr.row_next[side];
    end
  end

  for (genvar stream = 0; stream < 3; stream++) begin : g_stream
    for (genvar r = 0; r < RowsMax; r++) begin : g_row
      always_ff @(posedge clk) begin
        if (mat_wr.valid) begin
          for (int c = 0; c < SubblockCols; c++) begin
            if (row[stream] == RowsW'(r) && window_en[stream][c]) begin
              y_q[stream][r][c] <= window_data[stream][c];
            end else if (row_next[stream] == RowsW'(r) && window_en[stream][SubblockCols+c]) begin
              y_q[stream][r][c] <= window_data[stream][SubblockCols+c];
            end
          end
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
