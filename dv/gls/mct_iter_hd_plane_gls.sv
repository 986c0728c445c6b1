// Routed plane netlist in place of every plane of the hard-decision store
module mct_iter_hd_plane
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso    = SisoMax,
    parameter  bit          Buffer     = 1'b0,
    localparam int unsigned Banks      = NumSiso / 2,
    localparam int unsigned ColumnRows = ChunkRows / NumSiso,
    localparam int unsigned IndexW     = (ColumnRows > 1) ? $clog2(ColumnRows) : 1,
    localparam int unsigned WordW      = $clog2(hd_words(NumSiso))
) (
    input logic clk,

    input logic [Banks-1:0] wr_buffer,
    input logic [Banks-1:0] wr_en,
    input logic [Banks-1:0] wr_bit,
    input logic [Banks-1:0][WordW-1:0] wr_word,
    input logic [Banks-1:0][IndexW-1:0] wr_index,

    input logic rd_en,
    input logic [WordW-1:0] rd_word,
    output logic [Banks-1:0][ColumnRows-1:0] rd_data
);

  // The layout is of the buffer 0 plane, so a buffer 1 plane sees its banks'
  // buffer selects inverted
  mct_iter_hd_plane_netlist u_netlist (
      .clk      (clk),
      .wr_buffer(Buffer ? ~wr_buffer : wr_buffer),
      .wr_en    (wr_en),
      .wr_bit   (wr_bit),
      .wr_word  (wr_word),
      .wr_index (wr_index),
      .rd_en    (rd_en),
      .rd_word  (rd_word),
      .rd_data  (rd_data)
  );

endmodule
