// Lane network between the engines and lane-ordered slots, per engine group
//
// The N positions form aligned groups of whole segments, each group with its own
// size and shift. Engine e works on rank(e), its count of unfenced engines below it
// in its group, and rank k of the group at base B and size G lives in slot
// B + (k + shift) mod G. We build the map from a compaction over the fence mask and a
// rotation that wraps inside the group, each log2(N) stages of two-way selects. Scatter
// mode sends each engine's value to its slot, and gather mode gives each engine its
// slot, combinationally and with a valid bit.
module mct_lane_net #(
    parameter  int unsigned N         = 16,
    parameter  int unsigned Segments  = 4,
    parameter  int unsigned GroupLogW = 2,
    parameter  int unsigned Width     = 8,
    parameter  bit          Scatter   = 1'b0,
    localparam int unsigned SelW      = (N > 1) ? $clog2(N) : 1
) (
    input  logic [       N-1:0]                fence_mask,
    input  logic [Segments-1:0][GroupLogW-1:0] group_log,
    input  logic [Segments-1:0][     SelW-1:0] shift,
    input  logic [       N-1:0]                in_valid,
    input  logic [       N-1:0][    Width-1:0] in_data,
    output logic [       N-1:0]                out_valid,
    output logic [       N-1:0][    Width-1:0] out_data
);

  localparam int unsigned SegmentSize = N / Segments;
  localparam int unsigned SizeLogs = $clog2(Segments) + 1;

  if (N != (1 << SelW)) begin : g_check_n
    $error("mct_lane_net needs a power of two for N");
  end
  if ((Segments == 0) || (Segments != (1 << (SizeLogs - 1))) || (SegmentSize * Segments != N))
  begin : g_check_segments
    $error("mct_lane_net needs a power of two for Segments, at most N");
  end

  typedef logic [Width:0] entry_t;

  // Group of every position. A group_log beyond the array counts as the whole array.
  logic [N-1:0][SizeLogs-1:0] size_is;
  logic [N-1:0][SelW-1:0] span;
  logic [N-1:0][SelW-1:0] position_shift;

  always_comb begin
    for (int pos = 0; pos < N; pos++) begin
      size_is[pos] = '0;
      span[pos] = SelW'(N - 1);
      for (int size_log = 0; size_log < SizeLogs; size_log++) begin
        if (group_log[pos/SegmentSize] == GroupLogW'(size_log)) begin
          size_is[pos][size_log] = 1'b1;
          span[pos] = SelW'((SegmentSize << size_log) - 1);
        end
      end
      if (size_is[pos] == '0) size_is[pos][SizeLogs-1] = 1'b1;
      position_shift[pos] = shift[pos/SegmentSize];
    end
  end

  // Stage j of the compaction moves an unfenced engine down by 2^j when bit j of its
  // count of fenced engines below it in its group is set. No two engines ever meet,
  // and the moves of an engine add up to at most its place in the group.
  logic [SelW-1:0][N-1:0] move;

  always_comb begin
    logic [N-1:0] present;
    logic [N-1:0] present_next;
    logic [N-1:0][SelW-1:0] skip;
    logic [N-1:0][SelW-1:0] skip_next;
    logic [SelW-1:0] fenced;

    fenced = '0;
    for (int engine = 0; engine < N; engine++) begin
      if ((SelW'(engine) & span[engine]) == '0) fenced = '0;
      present[engine] = !fence_mask[engine];
      skip[engine] = fenced;
      if (fence_mask[engine]) fenced = fenced + 1'b1;
    end

    for (int stage = 0; stage < SelW; stage++) begin
      for (int pos = 0; pos < N; pos++) begin
        move[stage][pos] = present[pos] && skip[pos][stage];
      end
      for (int pos = 0; pos < N; pos++) begin
        if ((pos + (1 << stage) < N) && move[stage][(pos+(1<<stage))%N]) begin
          present_next[pos] = 1'b1;
          skip_next[pos] = skip[(pos+(1<<stage))%N];
        end else begin
          present_next[pos] = present[pos] && !move[stage][pos];
          skip_next[pos] = skip[pos];
        end
      end
      present = present_next;
      skip = skip_next;
    end
  end

  // Stage j of the rotation takes the entry 2^j away. Where that crosses the edge of
  // the group, a wrap select picks the entry G - 2^j away on the other side instead.
  // Stages of 2^j >= G leave the group alone, which takes the shift modulo G.
  logic [SelW-1:0][N-1:0] rotate;

  always_comb begin
    for (int stage = 0; stage < SelW; stage++) begin
      for (int pos = 0; pos < N; pos++) begin
        rotate[stage][pos] = position_shift[pos][stage] && (SelW'(1 << stage) <= span[pos]);
      end
    end
  end

  always_comb begin
    entry_t [N-1:0] entry;
    entry_t [N-1:0] entry_next;

    for (int pos = 0; pos < N; pos++) begin
      entry[pos] = {in_valid[pos], in_data[pos]};
    end

    if (Scatter) begin
      // Engines to ranks
      for (int pos = 0; pos < N; pos++) begin
        entry[pos][Width] = entry[pos][Width] && !fence_mask[pos];
      end
      for (int stage = 0; stage < SelW; stage++) begin
        for (int pos = 0; pos < N; pos++) begin
          if ((pos + (1 << stage) < N) && move[stage][(pos+(1<<stage))%N]) begin
            entry_next[pos] = entry[(pos+(1<<stage))%N];
          end else if (move[stage][pos]) begin
            entry_next[pos] = '0;
          end else begin
            entry_next[pos] = entry[pos];
          end
        end
        entry = entry_next;
      end

      // Ranks to slots
      for (int stage = 0; stage < SelW; stage++) begin
        for (int pos = 0; pos < N; pos++) begin
          entry_next[pos] = entry[pos];
          if (rotate[stage][pos]) begin
            if (pos >= (1 << stage)) entry_next[pos] = entry[(pos+N-(1<<stage))%N];
            for (int size_log = 0; size_log < SizeLogs; size_log++) begin
              if (((1 << stage) < (SegmentSize << size_log)) && size_is[pos][size_log] &&
                  ((pos % (SegmentSize << size_log)) < (1 << stage))) begin
                entry_next[pos] = entry[(pos+(SegmentSize<<size_log)-(1<<stage))%N];
              end
            end
          end
        end
        entry = entry_next;
      end
    end else begin
      // Slots to ranks
      for (int stage = 0; stage < SelW; stage++) begin
        for (int pos = 0; pos < N; pos++) begin
          entry_next[pos] = entry[pos];
          if (rotate[stage][pos]) begin
            if (pos + (1 << stage) < N) entry_next[pos] = entry[(pos+(1<<stage))%N];
            for (int size_log = 0; size_log < SizeLogs; size_log++) begin
              if (((1 << stage) < (SegmentSize << size_log)) && size_is[pos][size_log] &&
                  ((pos % (SegmentSize << size_log)) + (1 << stage) >= (SegmentSize << size_log)))
              begin
                entry_next[pos] = entry[(pos+N+(1<<stage)-(SegmentSize<<size_log))%N];
              end
            end
          end
        end
        entry = entry_next;
      end

      // Ranks to engines, the compaction run backwards
      for (int stage = SelW - 1; stage >= 0; stage--) begin
        for (int pos = 0; pos < N; pos++) begin
          if ((pos >= (1 << stage)) && move[stage][pos]) begin
            entry_next[pos] = entry[(pos+N-(1<<stage))%N];
          end else begin
            entry_next[pos] = entry[pos];
          end
        end
        entry = entry_next;
      end
      for (int pos = 0; pos < N; pos++) begin
        entry[pos][Width] = entry[pos][Width] && !fence_mask[pos];
      end
    end

    for (int pos = 0; pos < N; pos++) begin
      out_valid[pos] = entry[pos][Width];
      out_data[pos]  = entry[pos][Width-1:0];
    end
  end

endmodule
