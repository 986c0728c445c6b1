// Beta at the trellis end from the three tail steps of one constituent
module mct_tail_beta
  import mct_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    // index t holds trellis step K + t
    input logic [TailSteps-1:0][ChW-1:0] in_sys,
    input logic [TailSteps-1:0][ChW-1:0] in_par,

    // two cycles after in_valid, held until the next result
    output logic out_valid,
    output logic [NumStates-1:0][MetricW-1:0] out_beta
);

  localparam int signed TailMax = 15;
  localparam int unsigned TailW = 5;

  // Forced steps halve the states that matter on the way back from K+3. Only states 0 and
  // 1 at K+2 lead to state 0, so the known-state penalty of the other states never enters.
  localparam int unsigned MiddleStates = NumStates / 2;
  localparam int unsigned LastStates = NumStates / 4;

  function automatic logic [TailW-1:0] clamp(logic [ChW-1:0] value);
    logic signed [ChW-1:0] llr;
    llr = $signed(value);
    if (llr > ChW'(TailMax)) return TailW'(TailMax);
    if (llr < -ChW'(TailMax)) return TailW'(-TailMax);
    return TailW'(llr);
  endfunction

  // Tail branch of state s with u = s2 xor s3 and z = s1 xor s3
  function automatic logic [MetricW-1:0] tail_gamma(int unsigned state, logic [TailW-1:0] sys,
                                                    logic [TailW-1:0] par);
    logic [MetricW-1:0] gamma;
    gamma = '0;
    if ((((state >> 1) ^ state) & 1) == 0) gamma = gamma + MetricW'($signed(sys));
    if ((((state >> 2) ^ state) & 1) == 0) gamma = gamma + MetricW'($signed(par));
    return gamma;
  endfunction

  logic valid_s1;
  logic [TailSteps-1:0][TailW-1:0] sys_clamped;
  logic [TailSteps-1:0][TailW-1:0] par_clamped;
  logic [TailW-1:0] sys_first_s1;
  logic [TailW-1:0] par_first_s1;
  logic [LastStates-1:0][MetricW-1:0] beta_last;
  logic [MiddleStates-1:0][MetricW-1:0] beta_middle;
  logic [MiddleStates-1:0][MetricW-1:0] beta_middle_s1;
  logic [NumStates-1:0][MetricW-1:0] beta_first;

  for (genvar t = 0; t < TailSteps; t++) begin : g_clamp
    assign sys_clamped[t] = clamp(in_sys[t]);
    assign par_clamped[t] = clamp(in_par[t]);
  end

  // Stage 1: steps K+2 and K+1 from the known state at K+3
  for (genvar s = 0; s < LastStates; s++) begin : g_last
    assign beta_last[s] = tail_gamma(s, sys_clamped[2], par_clamped[2]);
  end

  for (genvar s = 0; s < MiddleStates; s++) begin : g_middle
    assign beta_middle[s] = beta_last[s/2] + tail_gamma(s, sys_clamped[1], par_clamped[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      beta_middle_s1 <= beta_middle;
      sys_first_s1   <= sys_clamped[0];
      par_first_s1   <= par_clamped[0];
    end
  end

  // Stage 2: step K
  for (genvar s = 0; s < NumStates; s++) begin : g_first
    assign beta_first[s] = beta_middle_s1[s/2] + tail_gamma(s, sys_first_s1, par_first_s1);
  end

  always_ff @(posedge clk) begin
    if (valid_s1) out_beta <= beta_first;
  end

endmodule
