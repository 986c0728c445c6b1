// Hard-decision store and its reader, driven by tb_hd_store.cpp
module tb_hd_store
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso    = SisoMax,
    localparam int unsigned ColumnRows = ChunkRows / NumSiso,
    localparam int unsigned IndexW     = (ColumnRows > 1) ? $clog2(ColumnRows) : 1,
    localparam int unsigned WordW      = $clog2(hd_words(NumSiso))
) (
    input logic clk,
    input logic rst_n,

    input logic [NumSiso-1:0] wr_buffer,
    input logic [1:0][NumSiso-1:0] wr_en,
    input logic [1:0][NumSiso-1:0] wr_bit,
    input logic [1:0][NumSiso-1:0][WordW-1:0] wr_word,
    input logic [1:0][NumSiso-1:0][IndexW-1:0] wr_index,

    input logic start,
    input logic [LaneCountW-1:0] cfg_p,
    input logic [KW-1:0] cfg_m,
    input logic [SegmentW-1:0] cfg_lead,
    input logic [GroupLogW-1:0] cfg_group_log,
    input logic [4:0] pad,
    input logic buffer,

    output logic out_valid,
    input logic out_ready,
    output logic [ChunkBits-1:0] out_data,
    output logic out_last,
    output logic changed,
    output logic busy
);

  logic rd_en;
  logic [WordW-1:0] rd_word;
  logic [1:0][1:0][NumSiso-1:0][ColumnRows-1:0] rd_data;

  mct_iter_hd_store #(
      .NumSiso(NumSiso)
  ) u_store (
      .clk      (clk),
      .wr_buffer(wr_buffer),
      .wr_en    (wr_en),
      .wr_bit   (wr_bit),
      .wr_word  (wr_word),
      .wr_index (wr_index),
      .rd_en    (rd_en),
      .rd_word  (rd_word),
      .rd_data  (rd_data)
  );

  mct_iter_reader #(
      .NumSiso(NumSiso)
  ) u_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .cfg_p        (cfg_p),
      .cfg_m        (cfg_m),
      .cfg_lead     (cfg_lead),
      .cfg_group_log(cfg_group_log),
      .pad          (pad),
      .buffer       (buffer),
      .rd_en        (rd_en),
      .rd_word      (rd_word),
      .rd_data      (rd_data),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .out_last     (out_last),
      .changed      (changed),
      .busy         (busy)
  );

endmodule
