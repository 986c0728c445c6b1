// Double-buffered hard-decision store
//
// A word holds one chunk of a sub-block. Column (h, j, g) of a word belongs to
// the write port of half h and bank j, and g picks one of the 16/S rows that
// share that bank in a whole-array block, so a read returns the bits in bank
// order and the reader rotates them. A block on a group owns the columns of
// its banks in every word, and each bank port writes the buffer of the block
// that owns the bank. The one read port returns the word of both buffers at
// the same address, which lets the reader compare an iteration's decisions
// with those of the iteration before.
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

  localparam int unsigned Banks = NumSiso / 2;

  // One plane per buffer, half and half of the banks, so each plane can be laid out on its own
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar half = 0; half < 2; half++) begin : g_half
      for (genvar part = 0; part < 2; part++) begin : g_part
        mct_iter_hd_plane #(
            .NumSiso(NumSiso),
            .Buffer (1'(buffer))
        ) u_plane (
            .clk      (clk),
            .wr_buffer(wr_buffer[part*Banks+:Banks]),
            .wr_en    (wr_en[half][part*Banks+:Banks]),
            .wr_bit   (wr_bit[half][part*Banks+:Banks]),
            .wr_word  (wr_word[half][part*Banks+:Banks]),
            .wr_index (wr_index[half][part*Banks+:Banks]),
            .rd_en    (rd_en),
            .rd_word  (rd_word),
            .rd_data  (rd_data[buffer][half][part*Banks+:Banks])
        );
      end
    end
  end

endmodule
