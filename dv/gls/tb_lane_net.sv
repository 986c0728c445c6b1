// Random vectors through a mct_lane_net netlist in Icarus, against the lane map
`timescale 1ns / 10ps
module tb_lane_net;

  parameter int N = 16;
  parameter int Segments = 4;
  parameter int Width = 80;
  parameter bit Scatter = 1'b0;
  parameter int Vectors = 5000;

  localparam int SelW = $clog2(N);
  localparam int SegmentSize = N / Segments;
  localparam int SizeLogs = $clog2(Segments) + 1;
  localparam int GroupLogW = 2;

  logic [N-1:0] fence_mask;
  logic [Segments*GroupLogW-1:0] group_log;
  logic [Segments*SelW-1:0] shift;
  logic [N-1:0] in_valid;
  logic [N*Width-1:0] in_data;
  wire [N-1:0] out_valid;
  wire [N*Width-1:0] out_data;

  logic [N-1:0] expected_valid;
  logic [N*Width-1:0] expected_data;

  int errors = 0;
  int checked = 0;

  mct_lane_net dut (
      .fence_mask(fence_mask),
      .group_log (group_log),
      .shift     (shift),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_data  (out_data)
  );

  // Groups from each start: the largest aligned size up to the one drawn there. Shifts
  // carry random bits above log2(G), which the network must ignore.
  task automatic draw_groups();
    int next;
    int size_log;
    int wanted;
    logic [SelW-1:0] group_shift;
    next = 0;
    for (int segment = 0; segment < Segments; segment++) begin
      if (segment == next) begin
        wanted = $urandom_range(0, SizeLogs - 1);
        size_log = 0;
        for (int candidate = 1; candidate < SizeLogs; candidate++) begin
          if ((segment % (1 << candidate) == 0) && (candidate <= wanted)) size_log = candidate;
        end
        group_shift = SelW'($urandom);
        for (int member = segment; member < segment + (1 << size_log); member++) begin
          group_log[member*GroupLogW+:GroupLogW] = GroupLogW'(size_log);
          shift[member*SelW+:SelW] = group_shift;
        end
        next = segment + (1 << size_log);
      end
    end
  endtask

  // Engine e of rank k among the unfenced engines below it in its group uses slot
  // B + (k + shift) mod G
  task automatic expect_map();
    int size;
    int base;
    int rank;
    int slot;
    int segment;
    expected_valid = '0;
    expected_data  = '0;
    for (int engine = 0; engine < N; engine++) begin
      segment = engine / SegmentSize;
      size = SegmentSize << group_log[segment*GroupLogW+:GroupLogW];
      base = engine - engine % size;
      rank = 0;
      for (int below = base; below < engine; below++) begin
        if (!fence_mask[below]) rank++;
      end
      slot = base + (rank + int'(shift[segment*SelW+:SelW])) % size;
      if (!fence_mask[engine]) begin
        if (Scatter) begin
          if (in_valid[engine]) begin
            expected_valid[slot] = 1'b1;
            expected_data[slot*Width+:Width] = in_data[engine*Width+:Width];
          end
        end else begin
          expected_valid[engine] = in_valid[slot];
          expected_data[engine*Width+:Width] = in_data[slot*Width+:Width];
        end
      end
    end
  endtask

  task automatic check(int vector);
    bit wrong;
    #1;
    expect_map();
    wrong = 1'b0;
    for (int pos = 0; pos < N; pos++) begin
      if (out_valid[pos] !== expected_valid[pos] || (expected_valid[pos] &&
          out_data[pos*Width+:Width] !== expected_data[pos*Width+:Width])) begin
        wrong = 1'b1;
        if (errors < 10) begin
          $display("vector %0d position %0d: valid %b data %h, expected %b %h", vector, pos,
                   out_valid[pos], out_data[pos*Width+:Width], expected_valid[pos],
                   expected_data[pos*Width+:Width]);
        end
      end
    end
    if (wrong) errors++;
    checked++;
    #1;
  endtask

  initial begin
    for (int vector = 0; vector < Vectors; vector++) begin
      draw_groups();
      // One vector in four has no fenced engine, and valids are mostly set
      fence_mask = ($urandom_range(0, 3) == 0) ? '0 : N'($urandom) & N'($urandom);
      in_valid = N'($urandom) | N'($urandom);
      for (int word = 0; word < (N * Width + 31) / 32; word++) begin
        in_data[word*32+:32] = $urandom;
      end
      check(vector);
    end

    $write("%0s lane_net_", (errors == 0) ? "PASS" : "FAIL");
    $write("%0s", Scatter ? "scatter" : "gather");
    $display(": %0d of %0d vectors wrong, N=%0d, %0d segments, %0d bits", errors, checked, N,
             Segments, Width);
    $finish;
  end

endmodule
