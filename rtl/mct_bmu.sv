// Radix-4 branch metrics and the gamma differences of one ACS direction
module mct_bmu
  import mct_pkg::*;
#(
    parameter bit Backward = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [1:0][ChW-1:0] in_sys,
    input logic [1:0][ExtW-1:0] in_apr,
    input logic [1:0][ChW-1:0] in_par,

    // two cycles after in_valid
    output logic out_valid,
    output logic [1:0][AprW-1:0] out_apr_sum,
    output logic [R4Labels-1:0][R4GammaW-1:0] out_gamma,
    output logic [NumStates-1:0][R4Pairs-1:0][MetricW-1:0] out_gamma_diff
);

  localparam int unsigned SumW = ExtW + 1;

  // Signed contribution of one input to the difference of two labels
  function automatic logic [MetricW-1:0] diff_term(logic [MetricW-1:0] value, bit first_bit,
                                                   bit second_bit);
    if (first_bit == second_bit) return '0;
    return first_bit ? -value : value;
  endfunction

  logic valid_s1;
  logic [1:0][AprW-1:0] apr_sum_s1;
  logic [1:0][ChW-1:0] par_s1;

  logic [1:0][R4GammaW-1:0] apr_sum_wide;
  logic [1:0][R4GammaW-1:0] par_wide;
  logic [R4Labels-1:0][R4GammaW-1:0] gamma;
  logic [NumStates-1:0][R4Pairs-1:0][MetricW-1:0] gamma_diff;

  // Stage 1: saturated systematic plus a-priori sum
  logic [1:0][AprW-1:0] apr_sum;

  for (genvar k = 0; k < 2; k++) begin : g_apr_sum
    logic signed [SumW-1:0] sum;
    assign sum = SumW'($signed(in_sys[k])) + SumW'($signed(in_apr[k]));
    always_comb begin
      if (sum > SumW'(AprMax)) apr_sum[k] = AprW'(AprMax);
      else if (sum < -SumW'(AprMax)) apr_sum[k] = AprW'(-AprMax);
      else apr_sum[k] = AprW'(sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      apr_sum_s1 <= apr_sum;
      par_s1 <= in_par;
    end
  end

  // Stage 2: gammas by label and per-state differences
  for (genvar k = 0; k < 2; k++) begin : g_extend
    assign apr_sum_wide[k] = R4GammaW'($signed(apr_sum_s1[k]));
    assign par_wide[k] = R4GammaW'($signed(par_s1[k]));
  end

  for (genvar label = 0; label < R4Labels; label++) begin : g_gamma
    localparam bit [3:0] Bits = 4'(label);
    assign gamma[label] = (Bits[3] ? '0 : apr_sum_wide[0]) + (Bits[2] ? '0 : par_wide[0]) +
        (Bits[1] ? '0 : apr_sum_wide[1]) + (Bits[0] ? '0 : par_wide[1]);
  end

  for (genvar s = 0; s < NumStates; s++) begin : g_state
    for (genvar p = 0; p < R4Pairs; p++) begin : g_pair
      localparam int unsigned LabelFirst = r4_path_label(Backward, s, R4PairFirst[p]);
      localparam int unsigned LabelSecond = r4_path_label(Backward, s, R4PairSecond[p]);
      localparam bit [3:0] BitsFirst = 4'(LabelFirst);
      localparam bit [3:0] BitsSecond = 4'(LabelSecond);

      assign gamma_diff[s][p] = diff_term(
          MetricW'($signed(apr_sum_s1[0])), BitsFirst[3], BitsSecond[3]
      ) + diff_term(
          MetricW'($signed(par_s1[0])), BitsFirst[2], BitsSecond[2]
      ) + diff_term(
          MetricW'($signed(apr_sum_s1[1])), BitsFirst[1], BitsSecond[1]
      ) + diff_term(
          MetricW'($signed(par_s1[1])), BitsFirst[0], BitsSecond[0]
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_apr_sum <= apr_sum_s1;
      out_gamma <= gamma;
      out_gamma_diff <= gamma_diff;
    end
  end

endmodule
