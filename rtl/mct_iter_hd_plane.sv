// One buffer, one half and half the banks of the hard-decision store
//
// The store is cut into eight planes, so each plane holds every word of its
// buffer for the write ports of half the banks of one half. A bank port
// writes here only while its bank writes this buffer.
module mct_iter_hd_plane
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso    = SisoMax,
    parameter  bit          Buffer     = 1'b0,
    localparam int unsigned Banks      = NumSiso / 2,
    localparam int unsigned ColumnRows = ChunkRows / NumSiso,
    localparam int unsigned IndexW     = (ColumnRows > 1) ? $clog2(ColumnRows) : 1,
    localparam int unsigned Words      = hd_words(NumSiso),
    localparam int unsigned WordW      = $clog2(Words)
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

  typedef logic [Banks-1:0][ColumnRows-1:0] word_t;

  word_t plane_q[Words];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (wr_en[bank] && (wr_buffer[bank] == Buffer)) begin
        plane_q[wr_word[bank]][bank][wr_index[bank]] <= wr_bit[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= plane_q[rd_word];
  end

endmodule
