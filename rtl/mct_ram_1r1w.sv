// RAM with one read and one write port, one cycle read latency
module mct_ram_1r1w #(
    parameter  int unsigned Words     = 64,
    parameter  int unsigned Width     = 8,
    parameter  int unsigned FoldMax   = 1,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data
);

`ifdef SYNTHESIS
  // Platform register files, the least macro area wins
  localparam int unsigned Shapes = 3;
  localparam int unsigned ShapeWords[Shapes] = '{32, 64, 128};
  localparam int unsigned ShapeBits[Shapes] = '{46, 64, 64};
  // Footprints from the LEF files, in units of 0.01 square micrometres
  localparam int unsigned ShapeArea[Shapes] = '{10214, 23408, 28090};
  // A flop bit is taken as 0.76 square micrometres: the DFFHQx4 (0.36), the AO21x1
  // that holds it (0.09) and its share of the read multiplexer (0.31)
  localparam int unsigned FlopBitArea = 76;
  localparam int unsigned FlopBitsMax = 4096;

  // Up to FoldMax consecutive words may share one macro word, written under the
  // macro's bit mask, so narrow arrays need not waste the macro's width.
  localparam int unsigned FoldLogMax = $clog2(FoldMax);

  function automatic int pick_tiling(int unsigned words, int unsigned width);
    int best = -1;
    int unsigned best_area = 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      for (int fold_log = 0; fold_log <= FoldLogMax; fold_log++) begin
        int unsigned fold = 1 << fold_log;
        int unsigned lines = (words + fold - 1) / fold;
        int unsigned rows = (lines + ShapeWords[shape] - 1) / ShapeWords[shape];
        int unsigned cols = (width * fold + ShapeBits[shape] - 1) / ShapeBits[shape];
        int unsigned area = rows * cols * ShapeArea[shape];
        if (fold > 1 && cols > 1) begin
          continue;
        end
        if (fold == 1 && words == ShapeWords[shape] && width == ShapeBits[shape]) begin
          return shape;
        end
        if (best < 0 || area < best_area) begin
          best = fold_log * Shapes + shape;
          best_area = area;
        end
      end
    end

    // Tiles must take at most half the area of flops, and the flow refuses large flop arrays
    if (words * width > FlopBitsMax || 2 * best_area <= words * width * FlopBitArea) begin
      return best;
    end
    return -1;
  endfunction

  localparam int Tiling = pick_tiling(Words, Width);
  localparam int MacroShape = (Tiling < 0) ? -1 : Tiling % Shapes;
  localparam int unsigned FoldLog = (Tiling < 0) ? 0 : Tiling / Shapes;
`else
  localparam int MacroShape = -1;
`endif

  if (FoldMax == 0 || (FoldMax & (FoldMax - 1)) != 0) begin : g_fold_check
    $error("FoldMax of %0d is not a power of two", FoldMax);
  end

  if (MacroShape < 0) begin : g_flops
    logic [Width-1:0] mem_q[Words];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

`ifdef SYNTHESIS
  if (MacroShape >= 0) begin : g_macros
    // We take the macros to return the old word when one address is read and
    // written at the same edge, as the flop model does. Read data is only
    // defined in the cycle after rd_en, so users must not rely on it holding.
    localparam int unsigned TileWords = ShapeWords[MacroShape];
    localparam int unsigned TileBits = ShapeBits[MacroShape];
    localparam int unsigned TileAddrW = $clog2(TileWords);
    localparam int unsigned Fold = 1 << FoldLog;
    localparam int unsigned Lines = (Words + Fold - 1) / Fold;
    localparam int unsigned Rows = (Lines + TileWords - 1) / TileWords;
    localparam int unsigned Cols = (Width * Fold + TileBits - 1) / TileBits;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*TileBits-1:0] wr_data_wide;
    logic [Cols*TileBits-1:0] wr_mask_wide;
    logic [Rows-1:0][Cols*TileBits-1:0] rd_data_rows;
    logic [AddrWidth-1:0] wr_line;
    logic [AddrWidth-1:0] rd_line;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] rd_row_q;

    assign wr_line = wr_addr >> FoldLog;
    assign rd_line = rd_addr >> FoldLog;
    assign wr_row  = RowW'(wr_line >> TileAddrW);
    assign rd_row  = RowW'(rd_line >> TileAddrW);

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    if (FoldLog == 0) begin : g_whole
      assign wr_data_wide = (Cols * TileBits)'(wr_data);
      assign wr_mask_wide = '1;
      assign rd_data = rd_data_rows[rd_row_q][Width-1:0];
    end else begin : g_fold
      // The word goes to every slot of the line and the mask picks its own
      logic [FoldLog-1:0] wr_slot;
      logic [FoldLog-1:0] rd_slot_q;

      assign wr_slot = FoldLog'(wr_addr);
      assign wr_data_wide = (Cols * TileBits)'({Fold{wr_data}});
      assign wr_mask_wide = (Cols * TileBits)'({Width{1'b1}}) << (wr_slot * Width);

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_slot_q <= FoldLog'(rd_addr);
        end
      end

      assign rd_data = rd_data_rows[rd_row_q][rd_slot_q*Width+:Width];
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_wr_en;
      logic tile_rd_en;

      assign tile_wr_en = wr_en && (wr_row == RowW'(row));
      assign tile_rd_en = rd_en && (rd_row == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (MacroShape == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (TileAddrW'(rd_line)),
              .rdata_out(rd_data_rows[row][col*TileBits+:TileBits]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (TileAddrW'(wr_line)),
              .wdata_in (wr_data_wide[col*TileBits+:TileBits]),
              .wmask_in (wr_mask_wide[col*TileBits+:TileBits])
          );
        end else if (MacroShape == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (TileAddrW'(rd_line)),
              .rdata_out(rd_data_rows[row][col*TileBits+:TileBits]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (TileAddrW'(wr_line)),
              .wdata_in (wr_data_wide[col*TileBits+:TileBits]),
              .wmask_in (wr_mask_wide[col*TileBits+:TileBits])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (TileAddrW'(rd_line)),
              .rdata_out(rd_data_rows[row][col*TileBits+:TileBits]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (TileAddrW'(wr_line)),
              .wdata_in (wr_data_wide[col*TileBits+:TileBits]),
              .wmask_in (wr_mask_wide[col*TileBits+:TileBits])
          );
        end
      end
    end
  end
`endif

endmodule
