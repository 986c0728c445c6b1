// RAM wrappers against a plain array, built with SYNTHESIS so the macro tiling is exercised

module tb_ram_shape #(
    parameter int unsigned Words   = 64,
    parameter int unsigned Width   = 8,
    parameter bit          OnePort = 1'b0,
    parameter int unsigned Seed    = 1
) (
    input  logic clk,
    input  logic run,
    output int   checks,
    output int   errors
);

  localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1;

  logic wr_en;
  logic rd_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [AddrWidth-1:0] rd_addr;
  logic [Width-1:0] wr_data;
  logic [Width-1:0] rd_data;
  logic [Width-1:0] model[Words];
  logic [Width-1:0] expected;
  logic expect_valid;
  logic [Width-1:0] written;
  int unsigned state = Seed;

  function automatic int unsigned mix(int unsigned value, int unsigned salt);
    int unsigned hash;
    hash = (value ^ salt) * 32'h9e37_79b1;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h85eb_ca6b;
    return hash ^ (hash >> 13);
  endfunction

  if (OnePort) begin : g_one_port
    mct_ram_1p #(
        .Words(Words),
        .Width(Width)
    ) u_ram (
        .clk    (clk),
        .en     (wr_en || rd_en),
        .wr_en  (wr_en),
        .addr   (wr_en ? wr_addr : rd_addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : g_two_port
    mct_ram_1r1w #(
        .Words(Words),
        .Width(Width)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

  // Fill every word first, then mix reads and writes
  int cycle;

  always_ff @(posedge clk) begin
    if (!run) begin
      checks <= 0;
      errors <= 0;
      expect_valid <= 1'b0;
      cycle <= 0;
    end else begin
      if (expect_valid) begin
        checks <= checks + 1;
        if (rd_data !== expected) begin
          errors <= errors + 1;
          if (errors < 3) begin
            $display("%m: word read %h, expected %h", rd_data, expected);
          end
        end
      end
      expect_valid <= rd_en;
      expected <= model[rd_addr];
      if (wr_en) model[wr_addr] <= wr_data;
      cycle <= cycle + 1;
    end
  end

  always_comb begin
    written = '0;
    for (int part = 0; part < Width; part += 16) begin
      written = (written << 16) | Width'(mix(state, 32'(part)) & 32'hffff);
    end
  end

  always_ff @(posedge clk) begin
    state <= mix(state, Seed);
  end

  always_comb begin
    if (cycle < int'(Words)) begin
      wr_en   = run;
      wr_addr = AddrWidth'(cycle);
      rd_en   = 1'b0;
      rd_addr = '0;
    end else begin
      wr_en   = run && mix(state, 101) % 2 == 0;
      wr_addr = AddrWidth'(mix(state, 102) % Words);
      rd_en   = run && !(OnePort && wr_en) && mix(state, 103) % 4 != 0;
      rd_addr = (mix(state, 104) % 4 == 0) ? wr_addr : AddrWidth'(mix(state, 105) % Words);
    end
    wr_data = written;
  end

endmodule

module tb_ram;

  // Deep tiling, an exact fit, depth tiling with spare bits and flops, for each port style
  localparam int Shapes = 8;
  localparam int ShapeWords[Shapes] = '{6144, 64, 196, 100, 2048, 6144, 300, 40};
  localparam int ShapeBits[Shapes] = '{8, 64, 32, 10, 39, 8, 100, 20};
  localparam bit ShapeOnePort[Shapes] = '{0, 0, 0, 0, 1, 1, 1, 1};

  logic clk = 1'b0;
  logic run = 1'b0;
  int checks[Shapes];
  int errors[Shapes];

  always #5 clk = !clk;

  for (genvar shape = 0; shape < Shapes; shape++) begin : g_shape
    tb_ram_shape #(
        .Words  (ShapeWords[shape]),
        .Width  (ShapeBits[shape]),
        .OnePort(ShapeOnePort[shape]),
        .Seed   (shape + 1)
    ) u_shape (
        .clk,
        .run,
        .checks(checks[shape]),
        .errors(errors[shape])
    );
  end

  initial begin
    int passed;
    int failed;
    passed = 0;
    failed = 0;
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (20000) @(posedge clk);
    for (int shape = 0; shape < Shapes; shape++) begin
      string style;
      style = ShapeOnePort[shape] ? "1p" : "1r1w";
      if (errors[shape] == 0 && checks[shape] > 1000) begin
        passed++;
        $display("PASS ram.%s_%0dx%0d: %0d reads checked", style, ShapeWords[shape],
                 ShapeBits[shape], checks[shape]);
      end else begin
        failed++;
        $display("FAIL ram.%s_%0dx%0d: %0d of %0d reads wrong", style, ShapeWords[shape],
                 ShapeBits[shape], errors[shape], checks[shape]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "RAM wrapper mismatch");
    $finish;
  end

endmodule
