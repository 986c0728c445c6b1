// One stream of the deinterleave pass.
//
// A row read from this stream's array is put back in column order (or taken
// from the duo-binary rows), saturated to channel width and queued. The writer
// then picks each chunk from the head row and drives this stream's code block
// buffer write data for both halves of every bank. Stream 2 holds y2 one column
// on, so its column 0 is the last column of the previous row, and streams 0 and
// 1 take the filler value in front of the block.
module mct_rr_deint_stream
  import mct_pkg::*;
#(
    parameter  int unsigned NumSiso = 16,
    parameter  int unsigned Stream  = 0,
    localparam int unsigned SisoW   = (NumSiso > 1) ? $clog2(NumSiso) : 1
) (
    input logic clk,
    input logic rst_n,

    // Row read
    input logic                               data_valid,
    input logic [SubblockCols-1:0][      4:0] sel,
    input logic [SubblockCols-1:0][SoftW-1:0] rd_data,
    input logic                               db,
    input logic [SubblockCols-1:0][SoftW-1:0] db_row,

    // Row queue
    input  logic       start,
    input  logic       row_pop,
    output logic       row_empty,
    output logic [1:0] row_count,

    // Chunk writer
    input  logic                                       chunk_fire,
    input  logic [          4:0]                       col,
    /* verilator lint_off UNUSEDSIGNAL */
    // Stream 2 has no filler
    input  logic [2*NumSiso-1:0]                       filler,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  NumSiso-1:0][  SisoW-1:0]          bank_lane,
    output logic [          1:0][NumSiso-1:0][ChW-1:0] wr_data,
    output logic [          3:0][    ChW-1:0]          tail
);

  localparam int unsigned Cols = SubblockCols;
  localparam int unsigned Chunk = 2 * NumSiso;
  localparam logic signed [SoftW-1:0] ChHigh = SoftW'(ChMax);
  localparam logic signed [SoftW-1:0] ChLow = -SoftW'(ChMax);
  localparam logic [ChW-1:0] FillerValue = ChW'(ChMax);
  localparam int unsigned TailCol = Cols - 4;

  typedef logic [Cols-1:0][ChW-1:0] row_t;

  function automatic logic [ChW-1:0] sat_ch(input logic [SoftW-1:0] value);
    logic signed [SoftW-1:0] v;
    v = $signed(value);
    if (v > ChHigh) begin
      return ChW'(ChMax);
    end else if (v < ChLow) begin
      return ChW'(-ChMax);
    end else begin
      return v[ChW-1:0];
    end
  endfunction

  // Column permutation
  logic [Cols-1:0][SoftW-1:0] lte_row;
  row_t row_in;
  row_t row_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // The row queue is sized by its count, so its full flag is not needed
  logic row_full;
  /* verilator lint_on UNUSEDSIGNAL */

  if (Stream == 2) begin : g_carry
    logic [SoftW-1:0] carry_q;

    always_ff @(posedge clk) begin
      if (data_valid) begin
        carry_q <= rd_data[sel[Cols-1]];
      end
    end

    always_comb begin
      lte_row[0] = carry_q;
      for (int column = 1; column < Cols; column++) begin
        lte_row[column] = rd_data[sel[column-1]];
      end
    end
  end else begin : g_direct
    always_comb begin
      for (int column = 0; column < Cols; column++) begin
        lte_row[column] = rd_data[sel[column]];
      end
    end
  end

  always_comb begin
    for (int column = 0; column < Cols; column++) begin
      row_in[column] = sat_ch(db ? db_row[column] : lte_row[column]);
    end
  end

  mct_fifo #(
      .Depth(2),
      .Width(Cols * ChW)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start),
      .push     (data_valid),
      .push_data(row_in),
      .pop      (row_pop),
      .head_data(row_head),
      .empty    (row_empty),
      .full     (row_full),
      .count    (row_count)
  );

  // Chunk to banks
  logic [Chunk-1:0][ChW-1:0] chunk_values;

  always_comb begin
    for (int index = 0; index < Chunk; index++) begin
      chunk_values[index] = row_head[col+5'(index)];
      if ((Stream < 2) && filler[index]) begin
        chunk_values[index] = FillerValue;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_fire) begin
      for (int half = 0; half < 2; half++) begin
        for (int bank = 0; bank < NumSiso; bank++) begin
          wr_data[half][bank] <= chunk_values[2*bank_lane[bank]+half];
        end
      end
    end
  end

  assign tail = row_head[TailCol+:4];

endmodule
