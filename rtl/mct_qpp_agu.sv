// QPP address unit for the decoder lanes
//
// We track pi(bM + t) as a quotient per lane and a remainder shared by all
// lanes, and move two trellis steps per command, forward or backward. The odd
// step of the pair is derived combinationally from the registered even step.
// To keep one modular add per register per cycle we also hold the increments
// of steps t-2 to t+1, each of which moves by 4*f2 mod K per command.
module mct_qpp_agu
  import mct_pkg::*;
#(
    parameter int unsigned Lanes = SisoMax
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // K only feeds the bound checker, because P and M carry everything we need
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [        KW-1:0]              cfg_k,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [LaneCountW-1:0]              cfg_p,
    input  logic       [        KW-1:0]              cfg_m,
    input  qpp_seed_t                                cfg_seed,
    input  logic                                     cfg_interleave,
    input  logic                                     cmd_init,
    input  logic                                     cmd_load,
    input  qpp_state_t                               load_state,
    input  logic                                     cmd_forward,
    input  logic                                     cmd_backward,
    output qpp_state_t                               state,
    output logic       [      RowW-1:0]              row_even,
    output logic       [      RowW-1:0]              row_odd,
    output logic       [     Lanes-1:0][SisoIdW-1:0] sub_even,
    output logic       [     Lanes-1:0][SisoIdW-1:0] sub_odd
);

  localparam int unsigned SumW = KW + 2;
  localparam int unsigned QSumW = SisoIdW + 3;

  typedef struct packed {
    logic [SisoIdW-1:0] q;
    logic [KW-1:0] r;
  } qpp_value_t;

  // Modular helpers on quotient and remainder pairs
  function automatic logic [SisoIdW-1:0] reduce_p(
      input logic [QSumW-1:0] value, input logic [QSumW-1:0] p1, input logic [QSumW-1:0] p2,
      input logic [QSumW-1:0] p3, input logic [QSumW-1:0] p4);
    if (value >= p4) return SisoIdW'(value - p4);
    else if (value >= p3) return SisoIdW'(value - p3);
    else if (value >= p2) return SisoIdW'(value - p2);
    else if (value >= p1) return SisoIdW'(value - p1);
    else return SisoIdW'(value);
  endfunction

  function automatic qpp_value_t add_value(input qpp_value_t a, input qpp_value_t b,
                                           input logic [KW-1:0] m, input logic [LaneCountW-1:0] p);
    qpp_value_t sum;
    logic [KW:0] r;
    logic [SisoIdW+1:0] q;
    logic carry;
    r = {1'b0, a.r} + {1'b0, b.r};
    carry = (r >= {1'b0, m});
    sum.r = carry ? KW'(r - {1'b0, m}) : KW'(r);
    q = (SisoIdW + 2)'(a.q) + (SisoIdW + 2)'(b.q) + (SisoIdW + 2)'(carry);
    sum.q = (q >= (SisoIdW + 2)'(p)) ? SisoIdW'(q - (SisoIdW + 2)'(p)) : SisoIdW'(q);
    return sum;
  endfunction

  function automatic qpp_value_t sub_value(input qpp_value_t a, input qpp_value_t b,
                                           input logic [KW-1:0] m, input logic [LaneCountW-1:0] p);
    qpp_value_t diff;
    logic borrow;
    logic [SisoIdW+1:0] q;
    borrow = (a.r < b.r);
    diff.r = borrow ? a.r + m - b.r : a.r - b.r;
    q = (SisoIdW + 2)'(a.q) + (SisoIdW + 2)'(p) - (SisoIdW + 2)'(b.q) - (SisoIdW + 2)'(borrow);
    diff.q = (q >= (SisoIdW + 2)'(p)) ? SisoIdW'(q - (SisoIdW + 2)'(p)) : SisoIdW'(q);
    return diff;
  endfunction

  // Seeds, or the identity in natural order
  qpp_value_t seed_delta;
  qpp_value_t seed_second;
  logic [Lanes-1:0][SisoIdW-1:0] seed_lane_q;
  logic [Lanes-1:0][SisoIdW-1:0] seed_lane_c;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      seed_lane_q[lane] = cfg_interleave ? cfg_seed.lane_q0[lane] : SisoIdW'(lane);
      seed_lane_c[lane] = cfg_interleave ? cfg_seed.lane_c[lane] : '0;
    end
    seed_delta.q  = cfg_interleave ? cfg_seed.delta_q0 : '0;
    seed_delta.r  = cfg_interleave ? cfg_seed.delta_r0 : KW'(1);
    seed_second.q = cfg_interleave ? cfg_seed.second_q : '0;
    seed_second.r = cfg_interleave ? cfg_seed.second_r : '0;
  end

  // Block constants, refreshed every cycle
  // They trail the configuration by one cycle, so a new configuration must not
  // meet a forward, backward or load command in its first cycle.
  qpp_value_t quad_q;
  logic [QSumW-1:0] p1_q;
  logic [QSumW-1:0] p2_q;
  logic [QSumW-1:0] p3_q;
  logic [QSumW-1:0] p4_q;
  logic [Lanes-1:0][SisoIdW-1:0] lane_c2_q;

  always_ff @(posedge clk) begin
    quad_q <= add_value(seed_second, seed_second, cfg_m, cfg_p);
    p1_q   <= QSumW'(cfg_p);
    p2_q   <= QSumW'({cfg_p, 1'b0});
    p3_q   <= QSumW'({cfg_p, 1'b0}) + QSumW'(cfg_p);
    p4_q   <= QSumW'({cfg_p, 2'b00});
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_c2_q[lane] <=
          reduce_p(QSumW'({seed_lane_c[lane], 1'b0}), QSumW'(cfg_p), QSumW'({cfg_p, 1'b0}), '1, '1);
    end
  end

  // Registered state and increments of steps t+1, t-1 and t-2
  qpp_state_t state_q;
  qpp_value_t delta;
  qpp_value_t delta_next_q;
  qpp_value_t delta_prev_q;
  qpp_value_t delta_prev2_q;

  assign delta.q = state_q.delta_q;
  assign delta.r = state_q.delta_r;

  // Odd step of the pair
  logic [KW:0] odd_sum;
  logic odd_carry;
  logic [KW-1:0] odd_rem;

  assign odd_sum   = {1'b0, state_q.rem} + {1'b0, delta.r};
  assign odd_carry = (odd_sum >= {1'b0, cfg_m});
  assign odd_rem   = odd_carry ? KW'(odd_sum - {1'b0, cfg_m}) : KW'(odd_sum);
  assign row_even  = RowW'(state_q.rem >> 1);
  assign row_odd   = RowW'(odd_rem >> 1);

  // Two steps forward
  logic [SumW-1:0] fwd_sum;
  logic [1:0] fwd_wraps;
  logic [KW-1:0] fwd_rem;

  always_comb begin
    fwd_sum = SumW'(state_q.rem) + SumW'(delta.r) + SumW'(delta_next_q.r);
    if (fwd_sum >= SumW'({cfg_m, 1'b0})) begin
      fwd_wraps = 2'd2;
      fwd_rem   = KW'(fwd_sum - SumW'({cfg_m, 1'b0}));
    end else if (fwd_sum >= SumW'(cfg_m)) begin
      fwd_wraps = 2'd1;
      fwd_rem   = KW'(fwd_sum - SumW'(cfg_m));
    end else begin
      fwd_wraps = 2'd0;
      fwd_rem   = KW'(fwd_sum);
    end
  end

  // Two steps backward
  logic [SumW-1:0] bwd_sum;
  logic [1:0] bwd_borrows;
  logic [KW-1:0] bwd_rem;

  always_comb begin
    bwd_sum = SumW'(state_q.rem) + SumW'({cfg_m, 1'b0}) - SumW'(delta_prev_q.r) -
        SumW'(delta_prev2_q.r);
    if (bwd_sum >= SumW'({cfg_m, 1'b0})) begin
      bwd_borrows = 2'd0;
      bwd_rem = KW'(bwd_sum - SumW'({cfg_m, 1'b0}));
    end else if (bwd_sum >= SumW'(cfg_m)) begin
      bwd_borrows = 2'd1;
      bwd_rem = KW'(bwd_sum - SumW'(cfg_m));
    end else begin
      bwd_borrows = 2'd2;
      bwd_rem = KW'(bwd_sum);
    end
  end

  // Lane quotients
  // The carries arrive late from the remainder adders, so we reduce every
  // carry value in advance and let the carry pick the result.
  logic [Lanes-1:0][SisoIdW-1:0] fwd_lane_q;
  logic [Lanes-1:0][SisoIdW-1:0] bwd_lane_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [QSumW-1:0] odd_base;
    logic [QSumW-1:0] fwd_base;
    logic [QSumW-1:0] bwd_base;
    logic [1:0][SisoIdW-1:0] odd_options;
    logic [2:0][SisoIdW-1:0] fwd_options;
    logic [2:0][SisoIdW-1:0] bwd_options;

    assign odd_base = QSumW'(state_q.lane_q[lane]) + QSumW'(delta.q) + QSumW'(seed_lane_c[lane]);
    assign fwd_base = QSumW'(state_q.lane_q[lane]) + QSumW'(delta.q) + QSumW'(delta_next_q.q) +
        QSumW'(lane_c2_q[lane]);
    assign bwd_base = QSumW'(state_q.lane_q[lane]) + p4_q - QSumW'(delta_prev_q.q) -
        QSumW'(delta_prev2_q.q) - QSumW'(lane_c2_q[lane]);

    for (genvar carry = 0; carry < 3; carry++) begin : g_carry
      if (carry < 2) begin : g_odd
        assign odd_options[carry] = reduce_p(odd_base + QSumW'(carry), p1_q, p2_q, p3_q, p4_q);
      end
      assign fwd_options[carry] = reduce_p(fwd_base + QSumW'(carry), p1_q, p2_q, p3_q, p4_q);
      assign bwd_options[carry] = reduce_p(bwd_base - QSumW'(carry), p1_q, p2_q, p3_q, p4_q);
    end

    assign sub_even[lane] = state_q.lane_q[lane];
    assign sub_odd[lane] = odd_options[odd_carry];
    assign fwd_lane_q[lane] = fwd_options[fwd_wraps];
    assign bwd_lane_q[lane] = bwd_options[bwd_borrows];
  end

  // Command select
  qpp_state_t state_d;
  qpp_value_t start_delta;
  qpp_value_t fwd_delta;
  qpp_value_t delta_next_d;
  qpp_value_t delta_prev_d;
  qpp_value_t delta_prev2_d;
  logic state_en;

  assign state_en = cmd_init || cmd_load || cmd_forward || cmd_backward;
  assign start_delta = cmd_init ? seed_delta : {load_state.delta_q, load_state.delta_r};
  assign fwd_delta = add_value(delta, quad_q, cfg_m, cfg_p);

  always_comb begin
    state_d = state_q;
    delta_next_d = delta_next_q;
    delta_prev_d = delta_prev_q;
    delta_prev2_d = delta_prev2_q;
    if (cmd_init || cmd_load) begin
      if (cmd_init) begin
        state_d.step = '0;
        state_d.rem = '0;
        state_d.lane_q = '0;
        for (int lane = 0; lane < Lanes; lane++) begin
          state_d.lane_q[lane] = seed_lane_q[lane];
        end
      end else begin
        state_d = load_state;
      end
      state_d.delta_q = start_delta.q;
      state_d.delta_r = start_delta.r;
      delta_next_d = add_value(start_delta, seed_second, cfg_m, cfg_p);
      delta_prev_d = sub_value(start_delta, seed_second, cfg_m, cfg_p);
      delta_prev2_d = sub_value(start_delta, quad_q, cfg_m, cfg_p);
    end else if (cmd_forward) begin
      state_d.step = state_q.step + KW'(2);
      state_d.rem = fwd_rem;
      state_d.lane_q[Lanes-1:0] = fwd_lane_q;
      state_d.delta_q = fwd_delta.q;
      state_d.delta_r = fwd_delta.r;
      delta_next_d = add_value(delta_next_q, quad_q, cfg_m, cfg_p);
      delta_prev_d = delta_next_q;
      delta_prev2_d = delta;
    end else if (cmd_backward) begin
      state_d.step = state_q.step - KW'(2);
      state_d.rem = bwd_rem;
      state_d.lane_q[Lanes-1:0] = bwd_lane_q;
      state_d.delta_q = delta_prev2_q.q;
      state_d.delta_r = delta_prev2_q.r;
      delta_next_d = delta_prev_q;
      delta_prev_d = sub_value(delta_prev_q, quad_q, cfg_m, cfg_p);
      delta_prev2_d = sub_value(delta_prev2_q, quad_q, cfg_m, cfg_p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (state_en) begin
      delta_next_q  <= delta_next_d;
      delta_prev_q  <= delta_prev_d;
      delta_prev2_q <= delta_prev2_d;
    end
  end

  assign state = state_q;

endmodule
