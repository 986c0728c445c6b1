// QPP address unit for the decoder lanes
//
// We track pi(bM + t) as a quotient per lane and a remainder shared by all
// lanes, and move two trellis steps per command, forward or backward. The odd
// step of the pair sits in registers of its own, stepped in parallel with the
// even step, so every output comes straight from a flop. To keep one modular
// add per register per cycle we also hold the increments of steps t-2 to t+2.
//
// A unit may serve a slice of the block's lanes: unit lane l is block lane
// cfg_lane_base + l, which picks its seeds and its natural-order quotient.
//
// For the duo-binary code a separate ARP datapath beside it moves one couple
// per command, adding one of four increments picked by the couple index mod 4,
// and cfg_code selects which of the two drives the outputs.
//
// In encoder mode the unit also walks eight consecutive positions pi(8j) to
// pi(8j+7), loaded by cmd_init and moved by eight per cmd_forward, and
// offers them on state (four couples pi(4j) to pi(4j+3) for the duo-binary
// code). The lane-parallel part then runs in natural order on the
// configuration the encoder gives it (P = 1, M = K) and goes unused.
module mct_qpp_agu
  import mct_pkg::*;
#(
    parameter int unsigned Lanes = SisoMax,
    parameter bit EncoderMode = 1'b0,
    parameter int unsigned EncLanes = 8,
    parameter type state_t = qpp_state_t,
    localparam int unsigned EncCouples = 4
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Without encoder mode K only feeds the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [        KW-1:0]              cfg_k,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [LaneCountW-1:0]              cfg_p,
    input  logic       [        KW-1:0]              cfg_m,
    input  qpp_seed_t                                cfg_seed,
    input  logic                                     cfg_interleave,
    // First lane of the block that lane 0 of this unit serves
    input  logic       [   SisoIdW-1:0]              cfg_lane_base = '0,
    input  code_e                                    cfg_code,
    input  arp_seed_t                                cfg_arp,
    input  logic                                     cmd_init,
    input  logic                                     cmd_load,
    input  qpp_state_t                               load_state,
    input  logic                                     cmd_forward,
    input  logic                                     cmd_backward,
    // Encoder seeds: pi(0..7), their steps of eight and 128·f2 mod K
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [  EncLanes-1:0][     KW-1:0] enc_pos0 = '0,
    input  logic       [  EncLanes-1:0][     KW-1:0] enc_step0 = '0,
    input  logic       [        KW-1:0]              enc_grow = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    output state_t                                   state,
    output logic       [      RowW-1:0]              row_even,
    output logic       [      RowW-1:0]              row_odd,
    output logic       [     Lanes-1:0][SisoIdW-1:0] sub_even,
    output logic       [     Lanes-1:0][SisoIdW-1:0] sub_odd,
    output logic                                     couple_odd,
    output logic       [EncCouples-1:0]              enc_couple_odd
);

  localparam int unsigned SumW = KW + 2;
  localparam int unsigned QSumW = SisoIdW + 3;
  localparam int unsigned GroupLanes = 4;
  localparam int unsigned Groups = (Lanes + GroupLanes - 1) / GroupLanes;

  typedef struct packed {
    logic [SisoIdW-1:0] q;
    logic [KW-1:0] r;
  } qpp_value_t;

  typedef struct packed {
    logic [QSumW-1:0] p4;
    logic [QSumW-1:0] p3;
    logic [QSumW-1:0] p2;
    logic [QSumW-1:0] p1;
  } p_multiples_t;

  // Modular helpers on quotient and remainder pairs
  function automatic p_multiples_t multiples_of(input logic [LaneCountW-1:0] p);
    p_multiples_t multiples;
    multiples.p1 = QSumW'(p);
    multiples.p2 = QSumW'({p, 1'b0});
    multiples.p3 = QSumW'({p, 1'b0}) + QSumW'(p);
    multiples.p4 = QSumW'({p, 2'b00});
    return multiples;
  endfunction

  // The last multiple at or below the value wins, and the borrow of each
  // difference doubles as its compare. Sums that stay under 3P or 4P try only
  // the lower multiples.
  function automatic logic [SisoIdW-1:0] reduce_p(
      input logic [QSumW-1:0] value, input p_multiples_t multiples, input int unsigned highest);
    logic [3:0][QSumW-1:0] limits;
    logic [QSumW:0] diff;
    logic [SisoIdW-1:0] result;
    limits = {multiples.p4, multiples.p3, multiples.p2, multiples.p1};
    result = SisoIdW'(value);
    for (int k = 0; k < 4; k++) begin
      diff = {1'b0, value} - {1'b0, limits[k]};
      if (k < int'(highest) && !diff[QSumW]) result = SisoIdW'(diff);
    end
    return result;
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

  function automatic qpp_value_t add_twice(input qpp_value_t a, input qpp_value_t b,
                                           input logic [KW-1:0] m, input p_multiples_t multiples);
    qpp_value_t sum;
    logic [SumW-1:0] r;
    logic [QSumW-1:0] q;
    r = SumW'(a.r) + SumW'({b.r, 1'b0});
    q = QSumW'(a.q) + QSumW'({b.q, 1'b0});
    if (r >= SumW'({m, 1'b0})) begin
      sum.r = KW'(r - SumW'({m, 1'b0}));
      q = q + QSumW'(2);
    end else if (r >= SumW'(m)) begin
      sum.r = KW'(r - SumW'(m));
      q = q + QSumW'(1);
    end else begin
      sum.r = KW'(r);
    end
    sum.q = reduce_p(q, multiples, 2);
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

  // The LTE registers hold still through a duo-binary job
  logic arp_mode;

  assign arp_mode = (cfg_code == CODE_DB);

  // Seeds, or the identity in natural order, from the block lane of each unit lane
  qpp_value_t seed_delta;
  qpp_value_t seed_second;
  p_multiples_t cfg_multiples;
  logic [Lanes-1:0][SisoIdW-1:0] block_lane;
  logic [Lanes-1:0][SisoIdW-1:0] seed_lane_q;
  logic [Lanes-1:0][SisoIdW-1:0] seed_lane_c;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      block_lane[lane]  = cfg_lane_base + SisoIdW'(lane);
      seed_lane_q[lane] = cfg_interleave ? cfg_seed.lane_q0[block_lane[lane]] : block_lane[lane];
      seed_lane_c[lane] = cfg_interleave ? cfg_seed.lane_c[block_lane[lane]] : '0;
    end
    seed_delta.q  = cfg_interleave ? cfg_seed.delta_q0 : '0;
    seed_delta.r  = cfg_interleave ? cfg_seed.delta_r0 : KW'(1);
    seed_second.q = cfg_interleave ? cfg_seed.second_q : '0;
    seed_second.r = cfg_interleave ? cfg_seed.second_r : '0;
  end

  assign cfg_multiples = multiples_of(cfg_p);

  // Block constants, refreshed every cycle
  // They trail the configuration by one cycle, so a new configuration must not
  // meet a forward, backward or load command in its first cycle.
  qpp_value_t quad_q;
  p_multiples_t [Groups-1:0] group_multiples_q;
  logic [Lanes-1:0][SisoIdW-1:0] lane_c_q;
  logic [Lanes-1:0][SisoIdW-1:0] lane_c2_q;

  always_ff @(posedge clk) begin
    quad_q <= add_value(seed_second, seed_second, cfg_m, cfg_p);
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_c_q[lane]  <= seed_lane_c[lane];
      lane_c2_q[lane] <= reduce_p(QSumW'({seed_lane_c[lane], 1'b0}), cfg_multiples, 2);
    end
  end

  // Every group of lanes gets its own copy of the multiples of P to cut the
  // fanout of each flop. The keep attribute stops synthesis from merging the
  // copies back into one.
  (* keep *)
  always_ff @(posedge clk) begin
    for (int group = 0; group < Groups; group++) begin
      group_multiples_q[group] <= cfg_multiples;
    end
  end

  // Registered state, odd step and increments of steps t+2 to t-2
  qpp_state_t state_q;
  logic [KW-1:0] odd_rem_q;
  logic [Lanes-1:0][SisoIdW-1:0] odd_sub_q;
  qpp_value_t delta;
  qpp_value_t delta_next_q;
  qpp_value_t delta_next2_q;
  qpp_value_t delta_prev_q;
  qpp_value_t delta_prev2_q;

  assign delta.q = state_q.delta_q;
  assign delta.r = state_q.delta_r;

  // Start of a block or a window
  logic start;
  qpp_state_t start_state;
  qpp_value_t start_delta;

  assign start = cmd_init || cmd_load;
  assign start_delta = cmd_init ? seed_delta : {load_state.delta_q, load_state.delta_r};

  always_comb begin
    start_state = load_state;
    if (cmd_init) begin
      start_state.step = '0;
      start_state.rem = '0;
      start_state.lane_q = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        start_state.lane_q[lane] = seed_lane_q[lane];
      end
    end
    start_state.delta_q = start_delta.q;
    start_state.delta_r = start_delta.r;
  end

  // One step from the start or the held state
  // This path uses the configuration of this cycle, because cmd_init may come
  // in the first cycle of a new configuration.
  logic [KW-1:0] one_base_rem;
  qpp_value_t one_delta;
  logic [KW:0] one_sum;
  logic one_carry;
  logic [KW-1:0] one_rem;

  assign one_base_rem = start ? start_state.rem : state_q.rem;
  assign one_delta = start ? start_delta : delta;
  assign one_sum = {1'b0, one_base_rem} + {1'b0, one_delta.r};
  assign one_carry = (one_sum >= {1'b0, cfg_m});
  assign one_rem = one_carry ? KW'(one_sum - {1'b0, cfg_m}) : KW'(one_sum);

  // Two steps forward, for the even and the odd step
  logic [SumW-1:0] fwd_sum;
  logic [1:0] fwd_wraps;
  logic [KW-1:0] fwd_rem;
  logic [SumW-1:0] odd_fwd_sum;
  logic [1:0] odd_fwd_wraps;
  logic [KW-1:0] odd_fwd_rem;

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

  always_comb begin
    odd_fwd_sum = SumW'(odd_rem_q) + SumW'(delta_next_q.r) + SumW'(delta_next2_q.r);
    if (odd_fwd_sum >= SumW'({cfg_m, 1'b0})) begin
      odd_fwd_wraps = 2'd2;
      odd_fwd_rem   = KW'(odd_fwd_sum - SumW'({cfg_m, 1'b0}));
    end else if (odd_fwd_sum >= SumW'(cfg_m)) begin
      odd_fwd_wraps = 2'd1;
      odd_fwd_rem   = KW'(odd_fwd_sum - SumW'(cfg_m));
    end else begin
      odd_fwd_wraps = 2'd0;
      odd_fwd_rem   = KW'(odd_fwd_sum);
    end
  end

  // Two steps backward, and one step back for the odd step
  logic [SumW-1:0] bwd_sum;
  logic [1:0] bwd_borrows;
  logic [KW-1:0] bwd_rem;
  logic odd_bwd_borrow;
  logic [KW-1:0] odd_bwd_rem;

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

  assign odd_bwd_borrow = (state_q.rem < delta_prev_q.r);
  assign odd_bwd_rem = odd_bwd_borrow ? state_q.rem + cfg_m - delta_prev_q.r :
      state_q.rem - delta_prev_q.r;

  // Lane quotients
  // The carries arrive late from the remainder adders, so we reduce every
  // carry value in advance and let the carry pick the result.
  logic [Lanes-1:0][SisoIdW-1:0] one_sub;
  logic [Lanes-1:0][SisoIdW-1:0] fwd_lane_q;
  logic [Lanes-1:0][SisoIdW-1:0] bwd_lane_q;
  logic [Lanes-1:0][SisoIdW-1:0] odd_fwd_sub;
  logic [Lanes-1:0][SisoIdW-1:0] odd_bwd_sub;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    p_multiples_t multiples;
    logic [SisoIdW-1:0] one_base_q;
    logic [QSumW-1:0] one_base;
    logic [QSumW-1:0] fwd_base;
    logic [QSumW-1:0] bwd_base;
    logic [QSumW-1:0] odd_fwd_base;
    logic [QSumW-1:0] odd_bwd_base;
    logic [1:0][SisoIdW-1:0] one_options;
    logic [2:0][SisoIdW-1:0] fwd_options;
    logic [2:0][SisoIdW-1:0] bwd_options;
    logic [2:0][SisoIdW-1:0] odd_fwd_options;
    logic [1:0][SisoIdW-1:0] odd_bwd_options;

    assign multiples = group_multiples_q[lane/GroupLanes];

    assign one_base_q = start ? start_state.lane_q[lane] : state_q.lane_q[lane];
    assign one_base = QSumW'(one_base_q) + QSumW'(one_delta.q) + QSumW'(seed_lane_c[lane]);
    assign fwd_base = QSumW'(state_q.lane_q[lane]) + QSumW'(delta.q) + QSumW'(delta_next_q.q) +
        QSumW'(lane_c2_q[lane]);
    assign bwd_base = QSumW'(state_q.lane_q[lane]) + multiples.p4 - QSumW'(delta_prev_q.q) -
        QSumW'(delta_prev2_q.q) - QSumW'(lane_c2_q[lane]);
    assign odd_fwd_base = QSumW'(odd_sub_q[lane]) + QSumW'(delta_next_q.q) +
        QSumW'(delta_next2_q.q) + QSumW'(lane_c2_q[lane]);
    assign odd_bwd_base = QSumW'(state_q.lane_q[lane]) + multiples.p2 -
        QSumW'(delta_prev_q.q) - QSumW'(lane_c_q[lane]);

    for (genvar carry = 0; carry < 3; carry++) begin : g_carry
      if (carry < 2) begin : g_single
        assign one_options[carry] = reduce_p(one_base + QSumW'(carry), cfg_multiples, 4);
        assign odd_bwd_options[carry] = reduce_p(odd_bwd_base - QSumW'(carry), multiples, 2);
      end
      assign fwd_options[carry] = reduce_p(fwd_base + QSumW'(carry), multiples, 4);
      assign bwd_options[carry] = reduce_p(bwd_base - QSumW'(carry), multiples, 4);
      assign odd_fwd_options[carry] = reduce_p(odd_fwd_base + QSumW'(carry), multiples, 3);
    end

    assign one_sub[lane] = one_options[one_carry];
    assign fwd_lane_q[lane] = fwd_options[fwd_wraps];
    assign bwd_lane_q[lane] = bwd_options[bwd_borrows];
    assign odd_fwd_sub[lane] = odd_fwd_options[odd_fwd_wraps];
    assign odd_bwd_sub[lane] = odd_bwd_options[odd_bwd_borrow];
  end

  // Command select
  qpp_state_t state_d;
  qpp_value_t fwd_delta;
  qpp_value_t delta_next_d;
  qpp_value_t delta_next2_d;
  qpp_value_t delta_prev_d;
  qpp_value_t delta_prev2_d;
  logic [KW-1:0] odd_rem_d;
  logic [Lanes-1:0][SisoIdW-1:0] odd_sub_d;
  logic state_en;

  assign state_en  = !arp_mode && (start || cmd_forward || cmd_backward);
  assign fwd_delta = add_value(delta, quad_q, cfg_m, cfg_p);

  always_comb begin
    state_d = state_q;
    delta_next_d = delta_next_q;
    delta_next2_d = delta_next2_q;
    delta_prev_d = delta_prev_q;
    delta_prev2_d = delta_prev2_q;
    odd_rem_d = one_rem;
    odd_sub_d = one_sub;
    if (start) begin
      state_d = start_state;
      delta_next_d = add_value(start_delta, seed_second, cfg_m, cfg_p);
      delta_next2_d = add_twice(start_delta, seed_second, cfg_m, cfg_multiples);
      delta_prev_d = sub_value(start_delta, seed_second, cfg_m, cfg_p);
      delta_prev2_d = sub_value(start_delta, quad_q, cfg_m, cfg_p);
    end else if (cmd_forward) begin
      state_d.step = state_q.step + KW'(2);
      state_d.rem = fwd_rem;
      state_d.lane_q[Lanes-1:0] = fwd_lane_q;
      state_d.delta_q = fwd_delta.q;
      state_d.delta_r = fwd_delta.r;
      delta_next_d = add_value(delta_next_q, quad_q, cfg_m, cfg_p);
      delta_next2_d = add_value(delta_next2_q, quad_q, cfg_m, cfg_p);
      delta_prev_d = delta_next_q;
      delta_prev2_d = delta;
      odd_rem_d = odd_fwd_rem;
      odd_sub_d = odd_fwd_sub;
    end else if (cmd_backward) begin
      state_d.step = state_q.step - KW'(2);
      state_d.rem = bwd_rem;
      state_d.lane_q[Lanes-1:0] = bwd_lane_q;
      state_d.delta_q = delta_prev2_q.q;
      state_d.delta_r = delta_prev2_q.r;
      delta_next_d = delta_prev_q;
      delta_next2_d = delta;
      delta_prev_d = sub_value(delta_prev_q, quad_q, cfg_m, cfg_p);
      delta_prev2_d = sub_value(delta_prev2_q, quad_q, cfg_m, cfg_p);
      odd_rem_d = odd_bwd_rem;
      odd_sub_d = odd_bwd_sub;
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
      delta_next2_q <= delta_next2_d;
      delta_prev_q  <= delta_prev_d;
      delta_prev2_q <= delta_prev2_d;
    end
  end

  // The odd step loads every cycle, so without a command it follows the
  // configuration one cycle late, like the block constants.
  always_ff @(posedge clk) begin
    odd_rem_q <= odd_rem_d;
    odd_sub_q <= odd_sub_d;
  end

  // ARP increments, block constants like the ones above
  qpp_value_t [EncCouples-1:0] arp_increment_q;
  logic [Groups-1:0][LaneCountW-1:0] arp_group_p_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < EncCouples; c++) begin
      arp_increment_q[c].q <= cfg_interleave ? cfg_arp.increment_q[c] : '0;
      arp_increment_q[c].r <= cfg_interleave ? KW'(cfg_arp.increment_r[c]) : KW'(1);
    end
  end

  // The ARP lanes take P from copies of their own, because sharing the LTE
  // copies nearly doubles their fanout.
  (* keep *)
  always_ff @(posedge clk) begin
    for (int group = 0; group < Groups; group++) begin
      arp_group_p_q[group] <= cfg_p;
    end
  end

  // ARP state: couple index, common remainder and lane quotients
  logic [KW-1:0] arp_step_q;
  logic [KW-1:0] arp_rem_q;
  logic [Lanes-1:0][SisoIdW-1:0] arp_lane_q;

  // Forward adds d(j mod 4), backward takes away d((j - 1) mod 4)
  logic [1:0] arp_back_class;
  qpp_value_t arp_fwd_increment;
  qpp_value_t arp_bwd_increment;
  logic [KW:0] arp_fwd_sum;
  logic arp_fwd_carry;
  logic [KW-1:0] arp_fwd_rem;
  logic arp_bwd_borrow;
  logic [KW-1:0] arp_bwd_rem;

  assign arp_back_class = arp_step_q[1:0] - 2'd1;
  assign arp_fwd_increment = arp_increment_q[arp_step_q[1:0]];
  assign arp_bwd_increment = arp_increment_q[arp_back_class];

  assign arp_fwd_sum = {1'b0, arp_rem_q} + {1'b0, arp_fwd_increment.r};
  assign arp_fwd_carry = (arp_fwd_sum >= {1'b0, cfg_m});
  assign arp_fwd_rem = arp_fwd_carry ? KW'(arp_fwd_sum - {1'b0, cfg_m}) : KW'(arp_fwd_sum);

  assign arp_bwd_borrow = (arp_rem_q < arp_bwd_increment.r);
  assign arp_bwd_rem = arp_bwd_borrow ? arp_rem_q + cfg_m - arp_bwd_increment.r :
      arp_rem_q - arp_bwd_increment.r;

  logic [Lanes-1:0][SisoIdW-1:0] arp_fwd_lane_q;
  logic [Lanes-1:0][SisoIdW-1:0] arp_bwd_lane_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_arp_lane
    p_multiples_t multiples;
    logic [QSumW-1:0] fwd_base;
    logic [QSumW-1:0] bwd_base;
    logic [1:0][SisoIdW-1:0] fwd_options;
    logic [1:0][SisoIdW-1:0] bwd_options;

    assign multiples = multiples_of(arp_group_p_q[lane/GroupLanes]);
    assign fwd_base  = QSumW'(arp_lane_q[lane]) + QSumW'(arp_fwd_increment.q);
    assign bwd_base  = QSumW'(arp_lane_q[lane]) + multiples.p1 - QSumW'(arp_bwd_increment.q);

    for (genvar carry = 0; carry < 2; carry++) begin : g_carry
      assign fwd_options[carry] = reduce_p(fwd_base + QSumW'(carry), multiples, 1);
      assign bwd_options[carry] = reduce_p(bwd_base - QSumW'(carry), multiples, 1);
    end

    assign arp_fwd_lane_q[lane] = fwd_options[arp_fwd_carry];
    assign arp_bwd_lane_q[lane] = bwd_options[arp_bwd_borrow];
  end

  // pi(0) = 1 for every ARP block, so lane t starts at remainder 1 and quotient t·P0 mod P
  logic arp_state_en;
  logic [KW-1:0] arp_step_d;
  logic [KW-1:0] arp_rem_d;
  logic [Lanes-1:0][SisoIdW-1:0] arp_lane_d;

  assign arp_state_en = arp_mode && (start || cmd_forward || cmd_backward);

  always_comb begin
    arp_step_d = arp_step_q;
    arp_rem_d  = arp_rem_q;
    arp_lane_d = arp_lane_q;
    if (cmd_init) begin
      arp_step_d = '0;
      arp_rem_d  = cfg_interleave ? KW'(1) : '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        arp_lane_d[lane] = cfg_interleave ? cfg_arp.lane_q0[block_lane[lane]] : block_lane[lane];
      end
    end else if (cmd_load) begin
      arp_step_d = load_state.step;
      arp_rem_d  = load_state.rem;
      arp_lane_d = load_state.lane_q[Lanes-1:0];
    end else if (cmd_forward) begin
      arp_step_d = arp_step_q + KW'(1);
      arp_rem_d  = arp_fwd_rem;
      arp_lane_d = arp_fwd_lane_q;
    end else if (cmd_backward) begin
      arp_step_d = arp_step_q - KW'(1);
      arp_rem_d  = arp_bwd_rem;
      arp_lane_d = arp_bwd_lane_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arp_step_q <= '0;
      arp_rem_q  <= '0;
      arp_lane_q <= '0;
    end else if (arp_state_en) begin
      arp_step_q <= arp_step_d;
      arp_rem_q  <= arp_rem_d;
      arp_lane_q <= arp_lane_d;
    end
  end

  // Encoder walk, one modular add per register per cycle
  if (EncoderMode) begin : g_encoder
    logic [EncLanes-1:0][KW-1:0] enc_pos_q;
    logic [EncLanes-1:0][KW-1:0] enc_step_q;
    logic [KW-1:0] enc_grow_q;

    function automatic logic [KW-1:0] add_mod_k(input logic [KW-1:0] a, input logic [KW-1:0] b,
                                                input logic [KW-1:0] k);
      logic [KW:0] sum;
      sum = {1'b0, a} + {1'b0, b};
      return (sum >= {1'b0, k}) ? KW'(sum - {1'b0, k}) : KW'(sum);
    endfunction

    // ARP start: pi(0) to pi(3) and the common step 4·P0 mod N, from a seed with P = 1
    logic [EncLanes-1:0][KW-1:0] arp_pos0;
    logic [EncLanes-1:0][KW-1:0] arp_step0;
    logic [KW-1:0] arp_quad;

    always_comb begin
      arp_pos0 = '0;
      arp_step0 = '0;
      arp_pos0[0] = KW'(1);
      for (int c = 1; c < EncCouples; c++) begin
        arp_pos0[c] = add_mod_k(arp_pos0[c-1], KW'(cfg_arp.increment_r[c-1]), cfg_k);
      end
      arp_quad = '0;
      for (int c = 0; c < EncCouples; c++) begin
        arp_quad = add_mod_k(arp_quad, KW'(cfg_arp.increment_r[c]), cfg_k);
      end
      for (int c = 0; c < EncCouples; c++) arp_step0[c] = arp_quad;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enc_pos_q  <= '0;
        enc_step_q <= '0;
        enc_grow_q <= '0;
      end else if (cmd_init) begin
        enc_pos_q  <= arp_mode ? arp_pos0 : enc_pos0;
        enc_step_q <= arp_mode ? arp_step0 : enc_step0;
        enc_grow_q <= arp_mode ? '0 : enc_grow;
      end else if (cmd_forward) begin
        for (int lane = 0; lane < EncLanes; lane++) begin
          enc_pos_q[lane]  <= add_mod_k(enc_pos_q[lane], enc_step_q[lane], cfg_k);
          enc_step_q[lane] <= add_mod_k(enc_step_q[lane], enc_grow_q, cfg_k);
        end
      end
    end

    assign state = enc_pos_q;
    for (genvar c = 0; c < EncCouples; c++) begin : g_couple
      assign enc_couple_odd[c] = enc_pos_q[c][0];
    end
  end else begin : g_decoder
    qpp_state_t arp_state;

    always_comb begin
      arp_state = '0;
      arp_state.step = arp_step_q;
      arp_state.rem = arp_rem_q;
      arp_state.lane_q[Lanes-1:0] = arp_lane_q;
    end

    assign state = arp_mode ? arp_state : state_q;
    assign enc_couple_odd = '0;
  end

  // Outputs from flops, through the code select
  // A couple fills one row across both halves, and M is even, so the parity of
  // the natural couple index is the low bit of the common remainder.
  assign row_even   = arp_mode ? RowW'(arp_rem_q) : RowW'(state_q.rem >> 1);
  assign row_odd    = arp_mode ? RowW'(arp_rem_q) : RowW'(odd_rem_q >> 1);
  assign sub_even   = arp_mode ? arp_lane_q : state_q.lane_q[Lanes-1:0];
  assign sub_odd    = arp_mode ? arp_lane_q : odd_sub_q;
  assign couple_odd = arp_rem_q[0];

endmodule
