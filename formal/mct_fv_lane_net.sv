// Proof and simulation harness for the grouped gather and scatter of mct_lane_net
module mct_fv_lane_net #(
    parameter int unsigned N        = 4,
    parameter int unsigned Segments = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  localparam int unsigned SelW = $clog2(N);
  localparam int unsigned SegmentSize = N / Segments;
  localparam int unsigned SizeLogs = $clog2(Segments) + 1;
  localparam int unsigned GroupLogW = 2;
  localparam int unsigned Width = SelW;
  localparam int unsigned RequestAt = N;
  localparam int unsigned ShiftAt = RequestAt + GroupLogW * Segments;
  localparam int unsigned ValidAt = ShiftAt + SelW * Segments;
  localparam int unsigned MixAt = ValidAt + N;

  if (MixAt + Width > 64) begin : g_check_stim
    $error("mct_fv_lane_net needs more stimulus bits than it has");
  end

  typedef logic [SelW-1:0] pos_t;
  typedef logic [Width-1:0] value_t;

  logic   [N-1:0] fence_mask;
  logic   [N-1:0] in_valid;
  value_t [N-1:0] in_data;

  assign fence_mask = stim[0+:N];
  assign in_valid   = stim[ValidAt+:N];

  // Distinct values, so an output names the position it came from
  for (genvar pos = 0; pos < N; pos++) begin : g_data
    assign in_data[pos] = value_t'(pos) ^ stim[MixAt+:Width];
  end

  // Groups: from each group start, the largest aligned size up to the one requested there.
  // Every segment of a group carries the group's size and the shift drawn at its start,
  // with random bits above log2(G), which the network must ignore.
  logic [Segments-1:0][GroupLogW-1:0] group_log;
  logic [Segments-1:0][SelW-1:0] shift;

  always_comb begin
    int unsigned next;
    int unsigned size_log;
    next = 0;
    group_log = '0;
    shift = '0;
    for (int segment = 0; segment < Segments; segment++) begin
      if (segment == next) begin
        size_log = 0;
        for (int candidate = 1; candidate < SizeLogs; candidate++) begin
          if ((segment % (1 << candidate) == 0) &&
              (candidate <= int'(stim[RequestAt+GroupLogW*segment+:GroupLogW]))) begin
            size_log = candidate;
          end
        end
        for (int member = 0; member < Segments; member++) begin
          if ((member >= segment) && (member < segment + (1 << size_log))) begin
            group_log[member] = GroupLogW'(size_log);
            shift[member] = stim[ShiftAt+SelW*segment+:SelW];
          end
        end
        next = segment + (1 << size_log);
      end
    end
  end

  logic   [N-1:0] gather_valid;
  value_t [N-1:0] gather_data;
  logic   [N-1:0] scatter_valid;
  value_t [N-1:0] scatter_data;

  mct_lane_net #(
      .N        (N),
      .Segments (Segments),
      .GroupLogW(GroupLogW),
      .Width    (Width),
      .Scatter  (1'b0)
  ) u_gather (
      .fence_mask(fence_mask),
      .group_log (group_log),
      .shift     (shift),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .out_valid (gather_valid),
      .out_data  (gather_data)
  );

  mct_lane_net #(
      .N        (N),
      .Segments (Segments),
      .GroupLogW(GroupLogW),
      .Width    (Width),
      .Scatter  (1'b1)
  ) u_scatter (
      .fence_mask(fence_mask),
      .group_log (group_log),
      .shift     (shift),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .out_valid (scatter_valid),
      .out_data  (scatter_data)
  );

  // Reference: the rank of an engine among the unfenced engines of its group below it,
  // and its slot at the group base plus rank and shift modulo G
  pos_t [N-1:0] engine_slot;
  logic [N-1:0] gather_expected_valid;
  value_t [N-1:0] gather_expected;
  logic [N-1:0] scatter_expected_valid;
  value_t [N-1:0] scatter_expected;
  logic slot_twice;

  always_comb begin
    int unsigned size;
    int unsigned base;
    int unsigned rank;
    gather_expected_valid = '0;
    gather_expected = '0;
    scatter_expected_valid = '0;
    scatter_expected = '0;
    slot_twice = 1'b0;
    for (int engine = 0; engine < N; engine++) begin
      size = SegmentSize << group_log[engine/SegmentSize];
      base = engine - engine % size;
      rank = 0;
      for (int below = 0; below < engine; below++) begin
        if ((below >= base) && !fence_mask[below]) rank = rank + 1;
      end
      engine_slot[engine] = pos_t'(base + (rank + int'(shift[engine/SegmentSize])) % size);

      if (!fence_mask[engine]) begin
        gather_expected_valid[engine] = in_valid[engine_slot[engine]];
        gather_expected[engine] = in_data[engine_slot[engine]];
        if (in_valid[engine]) begin
          slot_twice = slot_twice || scatter_expected_valid[engine_slot[engine]];
          scatter_expected_valid[engine_slot[engine]] = 1'b1;
          scatter_expected[engine_slot[engine]] = in_data[engine];
        end
      end
    end
  end

  logic [N-1:0] gather_ok;
  logic [N-1:0] scatter_ok;

  for (genvar pos = 0; pos < N; pos++) begin : g_check
    assign gather_ok[pos] = (gather_valid[pos] == gather_expected_valid[pos]) &&
        (!gather_expected_valid[pos] || gather_data[pos] == gather_expected[pos]);
    assign scatter_ok[pos] = (scatter_valid[pos] == scatter_expected_valid[pos]) &&
        (!scatter_expected_valid[pos] || scatter_data[pos] == scatter_expected[pos]);
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_one_slot :
  assert property (@(posedge clk) !rst_n || !slot_twice);
  a_gather :
  assert property (@(posedge clk) !rst_n || gather_ok == '1);
  a_scatter :
  assert property (@(posedge clk) !rst_n || scatter_ok == '1);
`else
  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_twice);

  for (genvar pos = 0; pos < N; pos++) begin : g_assert
    a_gather :
    assert property (@(posedge clk) disable iff (!rst_n) gather_ok[pos])
    else $error("gather to engine %0d", pos);
    a_scatter :
    assert property (@(posedge clk) disable iff (!rst_n) scatter_ok[pos])
    else $error("scatter to slot %0d", pos);
  end

`endif

endmodule
