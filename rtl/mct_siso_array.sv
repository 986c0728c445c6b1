// Array of SISO engines and its lane-to-engine map
//
// Each engine serves the block that owns its segment, and takes that block's
// algorithm, scale and code at the block's commit. The lanes of a pass run on
// the unfenced engines of the group in index order, so engine e takes lane
// pass_base + rank(e), where rank(e) counts the unfenced engines of its group
// below e. We give the rank out too, because the outputs of a pass drain while
// the next pass already reads.
module mct_siso_array
  import mct_pkg::*;
#(
    parameter  int unsigned NumSiso  = SisoMax,
    localparam int unsigned Segments = pack_segments(NumSiso),
    localparam int unsigned CtxW     = (Segments > 1) ? $clog2(Segments) : 1
) (
    input logic clk,
    input logic rst_n,

    // Blocks by context, and the owner of every segment
    input logic [Segments-1:0] ctx_commit,
    input logic [Segments-1:0] ctx_algo,
    input logic [Segments-1:0][ScaleW-1:0] ctx_scale,
    input logic [Segments-1:0] ctx_code,
    input logic [Segments-1:0][LaneCountW-1:0] ctx_p,
    input logic [Segments-1:0][CtxW-1:0] seg_ctx,
    input logic [Segments-1:0] seg_owned,
    input logic [NumSiso-1:0] fence_mask,

    // Steps by context
    input logic [Segments-1:0][LaneCountW-1:0] pass_base,
    input logic [Segments-1:0] in_valid,
    input logic [Segments-1:0] in_first,
    input logic [Segments-1:0] in_last,
    input logic [Segments-1:0] in_lane_first,
    input logic [Segments-1:0] in_lane_last,
    input logic [NumSiso-1:0][1:0][ChW-1:0] in_sys,
    input logic [NumSiso-1:0][1:0][ExtHalfW-1:0] in_apr,
    input logic [NumSiso-1:0][1:0][ChW-1:0] in_par,
    input logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] in_alpha_init,
    input logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] in_beta_init,

    output logic [NumSiso-1:0] out_valid,
    output logic [NumSiso-1:0] out_last,
    output logic [NumSiso-1:0][1:0][ExtHalfW-1:0] out_ext,
    output logic [NumSiso-1:0][1:0] out_hd,
    output logic [NumSiso-1:0] out_beta_valid,
    output logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] out_beta,
    output logic [NumSiso-1:0] out_alpha_valid,
    output logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] out_alpha,

    output logic [NumSiso-1:0][CtxW-1:0] engine_ctx,
    output logic [NumSiso-1:0][LaneCountW-1:0] engine_rank,
    output logic [NumSiso-1:0] engine_active,
    output logic [NumSiso-1:0] engine_busy,
    output logic [NumSiso-1:0] idle
);

  localparam int unsigned SegmentSize = NumSiso / Segments;

  // Block of every engine, taken at its owner's commit
  logic [NumSiso-1:0] algo_q;
  logic [NumSiso-1:0][ScaleW-1:0] scale_q;
  logic [NumSiso-1:0] code_q;

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_block
    localparam int unsigned Segment = engine / SegmentSize;

    logic take;

    assign take = seg_owned[Segment] && ctx_commit[seg_ctx[Segment]];

    // The code select feeds the datapath selects of every engine, so each engine keeps a copy
    // of its own. A block's first step reaches the engines several cycles after its commit.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        engine_ctx[engine] <= '0;
        algo_q[engine] <= ALGO_MAXLOG;
        scale_q[engine] <= '0;
        code_q[engine] <= CODE_LTE;
      end else if (take) begin
        engine_ctx[engine] <= seg_ctx[Segment];
        algo_q[engine] <= ctx_algo[seg_ctx[Segment]];
        scale_q[engine] <= ctx_scale[seg_ctx[Segment]];
        code_q[engine] <= ctx_code[seg_ctx[Segment]];
      end
    end
  end

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_engine
    localparam int unsigned Segment = engine / SegmentSize;

    logic [CtxW-1:0] owner;
    logic [LaneCountW:0] lane;

    // A segment is owned from its block's setup on, before the commit pulse that loads
    // engine_ctx, so lane and activity follow the live owner. Until that pulse engine_ctx
    // still names the previous block, whose window may be open beside this group.
    assign owner = seg_ctx[Segment];

    // Rank among the unfenced engines of the group, from its first engine
    always_comb begin
      engine_rank[engine] = '0;
      for (int below = 0; below < engine; below++) begin
        if (!fence_mask[below] && (below >= int'(owner) * int'(SegmentSize))) begin
          engine_rank[engine] = engine_rank[engine] + 1'b1;
        end
      end
    end

    assign lane = {1'b0, pass_base[owner]} + {1'b0, engine_rank[engine]};
    assign engine_active[engine] = seg_owned[Segment] && !fence_mask[engine] &&
        (lane < {1'b0, ctx_p[owner]});
    assign engine_busy[engine] = in_valid[owner] && engine_active[engine];

    mct_siso u_siso (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_algo       (algo_q[engine]),
        .cfg_scale      (scale_q[engine]),
        .cfg_code       (code_q[engine]),
        .in_valid       (engine_busy[engine]),
        .in_first       (in_first[owner]),
        .in_last        (in_last[owner]),
        .in_lane_first  (in_lane_first[owner]),
        .in_lane_last   (in_lane_last[owner]),
        .in_sys         (in_sys[engine]),
        .in_apr         (in_apr[engine]),
        .in_par         (in_par[engine]),
        .in_alpha_init  (in_alpha_init[engine]),
        .in_beta_init   (in_beta_init[engine]),
        .out_valid      (out_valid[engine]),
        .out_last       (out_last[engine]),
        .out_ext        (out_ext[engine]),
        .out_hd         (out_hd[engine]),
        .out_beta_valid (out_beta_valid[engine]),
        .out_beta       (out_beta[engine]),
        .out_alpha_valid(out_alpha_valid[engine]),
        .out_alpha      (out_alpha[engine]),
        .idle           (idle[engine])
    );
  end

endmodule
