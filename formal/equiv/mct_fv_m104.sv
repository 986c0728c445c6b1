// Miter of the address unit against M104, whose doubled step increment can keep a
// remainder of M
module mct_fv_m104
  import mct_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic       [        KW-1:0] cfg_k,
    input logic       [LaneCountW-1:0] cfg_p,
    input logic       [        KW-1:0] cfg_m,
    input qpp_seed_t                   cfg_seed,
    input logic                        cfg_interleave,
    input logic       [   SisoIdW-1:0] cfg_lane_base,
    input logic                        cfg_db,
    input arp_seed_t                   cfg_arp,
    input logic                        cmd_init,
    input logic                        cmd_load,
    input qpp_state_t                  load_state,
    input logic                        cmd_forward,
    input logic                        cmd_backward
);

  localparam int unsigned Lanes = 4;

  typedef struct packed {
    qpp_state_t state;
    logic [RowW-1:0] row_even;
    logic [RowW-1:0] row_odd;
    logic [Lanes-1:0][SisoIdW-1:0] sub_even;
    logic [Lanes-1:0][SisoIdW-1:0] sub_odd;
    logic [3:0] enc_couple_odd;
  } side_t;

  side_t gold;
  side_t gate;
  logic  gold_couple_odd;
  logic  gate_couple_odd;
  code_e code;

  assign code = cfg_db ? CODE_DB : CODE_LTE;

  mct_qpp_agu #(
      .Lanes(Lanes)
  ) u_gold_agu (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_k         (cfg_k),
      .cfg_p         (cfg_p),
      .cfg_m         (cfg_m),
      .cfg_seed      (cfg_seed),
      .cfg_interleave(cfg_interleave),
      .cfg_lane_base (cfg_lane_base),
      .cfg_code      (code),
      .cfg_arp       (cfg_arp),
      .cmd_init      (cmd_init),
      .cmd_load      (cmd_load),
      .load_state    (load_state),
      .cmd_forward   (cmd_forward),
      .cmd_backward  (cmd_backward),
      .state         (gold.state),
      .row_even      (gold.row_even),
      .row_odd       (gold.row_odd),
      .sub_even      (gold.sub_even),
      .sub_odd       (gold.sub_odd),
      .couple_odd    (gold_couple_odd),
      .enc_couple_odd(gold.enc_couple_odd)
  );

  mct_qpp_agu_gate #(
      .Lanes(Lanes)
  ) u_gate_agu (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_k         (cfg_k),
      .cfg_p         (cfg_p),
      .cfg_m         (cfg_m),
      .cfg_seed      (cfg_seed),
      .cfg_interleave(cfg_interleave),
      .cfg_lane_base (cfg_lane_base),
      .cfg_code      (mct_pkg_gate::code_e'(code)),
      .cfg_arp       (cfg_arp),
      .cmd_init      (cmd_init),
      .cmd_load      (cmd_load),
      .load_state    (load_state),
      .cmd_forward   (cmd_forward),
      .cmd_backward  (cmd_backward),
      .state         (gate.state),
      .row_even      (gate.row_even),
      .row_odd       (gate.row_odd),
      .sub_even      (gate.sub_even),
      .sub_odd       (gate.sub_odd),
      .couple_odd    (gate_couple_odd),
      .enc_couple_odd(gate.enc_couple_odd)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !rst_n);

  // Configuration as the checker of the unit takes it: one command at a time, M even,
  // and no load or step in the first cycle of a new configuration. The rule K = P·M is
  // left out, because no register that the mutant touches depends on K.
  typedef struct packed {
    logic [KW-1:0] k;
    logic [LaneCountW-1:0] p;
    logic [KW-1:0] m;
    qpp_seed_t seed;
    logic interleave;
    logic [SisoIdW-1:0] lane_base;
    logic db;
    arp_seed_t arp;
  } config_t;

  config_t config_now;
  config_t config_q;
  logic any_cmd;
  logic start;
  logic config_stable;

  assign config_now = '{
          k: cfg_k,
          p: cfg_p,
          m: cfg_m,
          seed: cfg_seed,
          interleave: cfg_interleave,
          lane_base: cfg_lane_base,
          db: cfg_db,
          arp: cfg_arp
      };

  always_ff @(posedge clk) config_q <= config_now;

  assign any_cmd = cmd_init || cmd_load || cmd_forward || cmd_backward;
  assign start = cmd_init || cmd_load;
  assign config_stable = (config_now == config_q);

  always_comb begin
    assume ($countones({cmd_init, cmd_load, cmd_forward, cmd_backward}) <= 1);
    assume (!any_cmd || ((cfg_p >= 1) && (int'(cfg_p) <= SisoMax) && !cfg_m[0] && (cfg_m != '0)));
    assume (!(cmd_load || cmd_forward || cmd_backward) || config_stable);
  end

  // LTE walk: an init or a load in LTE mode, with the configuration held since. The
  // decoder and the encoder start every walk so, and step only inside one.
  logic walk_q;
  logic in_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_q <= 1'b0;
    else walk_q <= !cfg_db && (start || in_walk);
  end

  assign in_walk = walk_q && config_stable;

  always_comb assume (!(cmd_forward || cmd_backward) || cfg_db || in_walk);

  // Seeds and loaded states in range, as setup and the saved window states give them
  function automatic logic value_ok(logic [SisoIdW-1:0] q, logic [KW-1:0] r);
    return (LaneCountW'(q) < cfg_p) && (r < cfg_m);
  endfunction

  logic seed_ok;
  logic load_ok;

  always_comb begin
    seed_ok = value_ok(cfg_seed.delta_q0, cfg_seed.delta_r0) &&
        value_ok(cfg_seed.second_q, cfg_seed.second_r);
    for (int lane = 0; lane < SisoMax; lane++) begin
      if (lane < int'(cfg_p)) begin
        seed_ok &= (LaneCountW'(cfg_seed.lane_q0[lane]) < cfg_p) &&
            (LaneCountW'(cfg_seed.lane_c[lane]) < cfg_p);
      end
    end
    load_ok = value_ok(load_state.delta_q, load_state.delta_r) && (load_state.rem < cfg_m);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (int'(cfg_lane_base) + lane < int'(cfg_p)) begin
        load_ok &= (LaneCountW'(load_state.lane_q[lane]) < cfg_p);
      end
    end
  end

  always_comb begin
    if (!cfg_db && (start || in_walk)) begin
      assume (seed_ok);
      assume (!cmd_load || load_ok);
    end
  end

  // The two sides hold the same registers but delta_next2_q, where a start can leave the
  // mutant with remainder M and one less quotient in place of remainder 0. The first step
  // after the start brings both sides back to one value, so until then the registers that
  // meet delta_next2_q in a step must be in range, which the induction needs.
  typedef struct packed {
    logic [SisoIdW-1:0] q;
    logic [KW-1:0] r;
  } value_t;

  logic fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_q <= 1'b0;
    else fresh_q <= !cfg_db && (start || (in_walk && fresh_q && !cmd_forward && !cmd_backward));
  end

  value_t gold_next2;
  value_t gate_next2;
  logic [SisoIdW-1:0] gold_q_before;
  logic next2_ok;
  logic range_ok;

  assign gold_next2 = u_gold_agu.delta_next2_q;
  assign gate_next2 = u_gate_agu.delta_next2_q;
  assign gold_q_before = (gold_next2.q == '0) ? SisoIdW'(cfg_p - 1'b1) : gold_next2.q - 1'b1;
  assign next2_ok = (gold_next2 == gate_next2) ||
      (fresh_q && (gold_next2.r == '0) && (LaneCountW'(gold_next2.q) < cfg_p) &&
       (gate_next2.r == cfg_m) && (gate_next2.q == gold_q_before));

  always_comb begin
    range_ok = value_ok(u_gold_agu.delta_next_q.q, u_gold_agu.delta_next_q.r) &&
        value_ok(u_gold_agu.quad_q.q, u_gold_agu.quad_q.r) &&
        value_ok(u_gold_agu.state_q.delta_q, u_gold_agu.state_q.delta_r) &&
        (u_gold_agu.state_q.rem < cfg_m) && (u_gold_agu.odd_rem_q < cfg_m);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (int'(cfg_lane_base) + lane < int'(cfg_p)) begin
        range_ok &= (LaneCountW'(u_gold_agu.state_q.lane_q[lane]) < cfg_p) &&
            (LaneCountW'(u_gold_agu.odd_sub_q[lane]) < cfg_p) &&
            (LaneCountW'(u_gold_agu.lane_c2_q[lane]) < cfg_p);
      end
    end
  end

  // A step in ARP mode also loads the odd registers, which only LTE mode shows, so the
  // odd outputs and registers are compared inside an LTE walk and the rest always
  side_t gold_read;
  side_t gate_read;
  logic odd_ok;

  // Lanes past P belong to no block, so their sub-block indices are not compared
  logic [Lanes-1:0] block_lane;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      block_lane[lane] = int'(cfg_lane_base) + lane < int'(cfg_p);
    end
  end

  always_comb begin
    gold_read = gold;
    gate_read = gate;
    if (!in_walk) begin
      gold_read.row_odd = '0;
      gate_read.row_odd = '0;
      gold_read.sub_odd = '0;
      gate_read.sub_odd = '0;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!block_lane[lane] && !cfg_db) begin
        gold_read.sub_odd[lane] = '0;
        gate_read.sub_odd[lane] = '0;
      end
    end
  end

  always_comb begin
    odd_ok = (u_gold_agu.odd_rem_q == u_gate_agu.odd_rem_q);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (block_lane[lane] && (u_gold_agu.odd_sub_q[lane] != u_gate_agu.odd_sub_q[lane])) begin
        odd_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      assert (gold_read == gate_read);
      assert (gold_couple_odd == gate_couple_odd);
      assert (!in_walk || next2_ok);
      assert (!(in_walk && fresh_q) || range_ok);
      assert (!in_walk || odd_ok);
    end
  end

endmodule
