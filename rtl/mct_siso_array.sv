// Array of SISO engines and its lane-to-engine map
//
// The lanes of a pass run on the unfenced engines in index order, so engine e
// takes lane pass_base + rank(e), where rank(e) counts the unfenced engines
// below e. Engines that are fenced or have no lane in the pass get no input.
// We give the rank out too, because the outputs of a pass drain while the
// next pass already reads.
module mct_siso_array
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax
) (
    input logic clk,
    input logic rst_n,

    input logic cfg_algo,
    input logic [ScaleW-1:0] cfg_scale,
    input logic cfg_code,
    input logic [LaneCountW-1:0] cfg_p,
    input logic [NumSiso-1:0] fence_mask,

    input logic [LaneCountW-1:0] pass_base,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic in_lane_first,
    input logic in_lane_last,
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

    output logic [NumSiso-1:0][LaneCountW-1:0] engine_rank,
    output logic [NumSiso-1:0] engine_active,
    output logic [LaneCountW-1:0] unfenced_count,
    output logic [NumSiso-1:0] idle
);

  // Lane map
  always_comb begin
    logic [LaneCountW-1:0] count;
    count = '0;
    for (int engine = 0; engine < NumSiso; engine++) begin
      engine_rank[engine] = count;
      if (!fence_mask[engine]) count = count + 1'b1;
    end
    unfenced_count = count;
  end

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_engine
    logic [LaneCountW:0] lane;
    logic code_q;

    // The code select feeds the datapath selects of every engine, so each engine takes it from
    // a copy of its own. A block's first step reaches the engines several cycles after commit.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) code_q <= CODE_LTE;
      else code_q <= cfg_code;
    end

    assign lane = {1'b0, pass_base} + {1'b0, engine_rank[engine]};
    assign engine_active[engine] = !fence_mask[engine] && (lane < {1'b0, cfg_p});

    mct_siso u_siso (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_algo       (cfg_algo),
        .cfg_scale      (cfg_scale),
        .cfg_code       (code_q),
        .in_valid       (in_valid && engine_active[engine]),
        .in_first       (in_first),
        .in_last        (in_last),
        .in_lane_first  (in_lane_first),
        .in_lane_last   (in_lane_last),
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
