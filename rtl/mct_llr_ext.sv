// A-posteriori LLRs, scaled extrinsics and hard decisions of one radix-4 step.
// Alpha and beta are first made relative to state 0 and then widened, so everything after
// the first stage is plain signed arithmetic. Each max* level has its own pipeline stage,
// and the result leaves seven cycles after the inputs.
module mct_llr_ext
  import mct_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cfg_algo,
    input logic [ScaleW-1:0] cfg_scale,

    input logic in_valid,
    input logic in_last,
    input logic [NumStates-1:0][MetricW-1:0] in_alpha,
    input logic [NumStates-1:0][MetricW-1:0] in_beta,
    input logic [R4Labels-1:0][R4GammaW-1:0] in_gamma,
    input logic [1:0][AprW-1:0] in_apr_sum,

    output logic out_valid,
    output logic out_last,
    output logic [1:0][ExtW-1:0] out_ext,
    output logic [1:0] out_hd
);

  localparam int unsigned Stages = 7;
  localparam int unsigned LlrW = 13;
  localparam int unsigned ProductW = LlrW + ScaleW + 1;
  localparam int signed RoundBias = ScaleOne / 2;
  localparam int unsigned ScaleShift = $clog2(ScaleOne);

  typedef logic signed [LlrW-1:0] llr_t;

  function automatic llr_t max_star(llr_t first, llr_t second, logic logmap);
    llr_t diff;
    llr_t magnitude;
    llr_t larger;
    diff = first - second;
    magnitude = diff < 0 ? -diff : diff;
    larger = diff < 0 ? second : first;
    if (logmap && magnitude < LlrW'(MaxStarTableSize)) begin
      return larger + LlrW'(MaxStarTable[magnitude[3:0]]);
    end
    return larger;
  endfunction

  logic logmap;
  logic [Stages:1] valid_s;
  logic [Stages:1] last_s;

  logic [NumStates-1:0][MetricW-1:0] alpha_relative;
  logic [NumStates-1:0][MetricW-1:0] beta_relative;
  llr_t [R4Symbols-1:0][NumStates-1:0] term;
  llr_t [R4Symbols-1:0][NumStates-1:0] term_s1;
  llr_t [R4Symbols-1:0][3:0] level1_s2;
  llr_t [R4Symbols-1:0][1:0] level2_s3;
  llr_t [R4Symbols-1:0] symbol_s4;
  llr_t [1:0][1:0] bit_metric_s5;
  llr_t [1:0] llr_s6;
  llr_t [1:0] raw_ext_s6;

  // A-priori sums ride along until the raw extrinsic is formed
  logic [5:1][1:0][AprW-1:0] apr_sum_s;

  assign logmap = cfg_algo == ALGO_LOGMAP;

  // Control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
      last_s  <= '0;
    end else begin
      valid_s <= {valid_s[Stages-1:1], in_valid};
      last_s  <= {last_s[Stages-1:1], in_valid & in_last};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) apr_sum_s[1] <= in_apr_sum;
    for (int stage = 2; stage <= 5; stage++) begin
      if (valid_s[stage-1]) apr_sum_s[stage] <= apr_sum_s[stage-1];
    end
  end

  // Stage 1: path terms from metrics relative to state 0
  for (genvar s = 0; s < NumStates; s++) begin : g_relative
    assign alpha_relative[s] = in_alpha[s] - in_alpha[0];
    assign beta_relative[s]  = in_beta[s] - in_beta[0];
  end

  for (genvar symbol = 0; symbol < R4Symbols; symbol++) begin : g_symbol
    for (genvar s = 0; s < NumStates; s++) begin : g_state
      localparam int unsigned Label = r4_label(s, symbol);
      localparam int unsigned EndState = r4_end_state(s, symbol);
      assign term[symbol][s] = LlrW'($signed(
          alpha_relative[s]
      )) + LlrW'($signed(
          in_gamma[Label]
      )) + LlrW'($signed(
          beta_relative[EndState]
      ));
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) term_s1 <= term;
  end

  // Stages 2 to 4: symbol trees in start-state order
  always_ff @(posedge clk) begin
    for (int symbol = 0; symbol < R4Symbols; symbol++) begin
      if (valid_s[1]) begin
        for (int i = 0; i < 4; i++) begin
          level1_s2[symbol][i] <= max_star(term_s1[symbol][2*i], term_s1[symbol][2*i+1], logmap);
        end
      end
      if (valid_s[2]) begin
        for (int i = 0; i < 2; i++) begin
          level2_s3[symbol][i] <=
              max_star(level1_s2[symbol][2*i], level1_s2[symbol][2*i+1], logmap);
        end
      end
      if (valid_s[3]) begin
        symbol_s4[symbol] <= max_star(level2_s3[symbol][0], level2_s3[symbol][1], logmap);
      end
    end
  end

  // Stage 5: bit metrics, index [bit][value]
  always_ff @(posedge clk) begin
    if (valid_s[4]) begin
      bit_metric_s5[0][0] <= max_star(symbol_s4[0], symbol_s4[1], logmap);
      bit_metric_s5[0][1] <= max_star(symbol_s4[2], symbol_s4[3], logmap);
      bit_metric_s5[1][0] <= max_star(symbol_s4[0], symbol_s4[2], logmap);
      bit_metric_s5[1][1] <= max_star(symbol_s4[1], symbol_s4[3], logmap);
    end
  end

  // Stage 6: LLRs and raw extrinsics
  always_ff @(posedge clk) begin
    if (valid_s[5]) begin
      for (int k = 0; k < 2; k++) begin
        llr_s6[k] <= bit_metric_s5[k][0] - bit_metric_s5[k][1];
        raw_ext_s6[k] <= bit_metric_s5[k][0] - bit_metric_s5[k][1] - LlrW'($signed(
            apr_sum_s[5][k]
        ));
      end
    end
  end

  // Stage 7: scale, round and saturate
  for (genvar k = 0; k < 2; k++) begin : g_scale
    logic signed [ProductW-1:0] product;
    logic signed [ProductW-1:0] scaled;
    logic [ExtW-1:0] ext;

    assign product = raw_ext_s6[k] * $signed({1'b0, cfg_scale}) + ProductW'(RoundBias);
    assign scaled  = product >>> ScaleShift;

    always_comb begin
      if (scaled > ProductW'(ExtMax)) ext = ExtW'(ExtMax);
      else if (scaled < -ProductW'(ExtMax)) ext = ExtW'(-ExtMax);
      else ext = ExtW'(scaled);
    end

    always_ff @(posedge clk) begin
      if (valid_s[6]) begin
        out_ext[k] <= ext;
        out_hd[k]  <= llr_s6[k] < 0;
      end
    end
  end

  assign out_valid = valid_s[Stages];
  assign out_last  = last_s[Stages];

endmodule
