// Hard-decision store cut out of the M95 miter, its read data shared by both sides
module mct_iter_hd_store
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso    = SisoMax,
    localparam int unsigned ColumnRows = ChunkRows / NumSiso,
    localparam int unsigned IndexW     = (ColumnRows > 1) ? $clog2(ColumnRows) : 1,
    localparam int unsigned Words      = hd_words(NumSiso),
    localparam int unsigned WordW      = $clog2(Words)
) (
    input logic clk,

    input logic [NumSiso-1:0] wr_buffer,
    input logic [1:0][NumSiso-1:0] wr_en,
    input logic [1:0][NumSiso-1:0] wr_bit,
    input logic [1:0][NumSiso-1:0][WordW-1:0] wr_word,
    input logic [1:0][NumSiso-1:0][IndexW-1:0] wr_index,

    input logic rd_en,
    input logic [WordW-1:0] rd_word,
    output logic [1:0][1:0][NumSiso-1:0][ColumnRows-1:0] rd_data
);

  assign rd_data = $bits(rd_data)'(mct_fv_m95.store_rd_data);

endmodule
