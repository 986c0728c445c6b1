// Command and configuration checks for mct_qpp_agu
module mct_qpp_agu_checker
  import mct_pkg::*;
#(
    parameter int unsigned Lanes = SisoMax
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic       [        KW-1:0]              cfg_k,
    input logic       [LaneCountW-1:0]              cfg_p,
    input logic       [        KW-1:0]              cfg_m,
    input qpp_seed_t                                cfg_seed,
    input logic                                     cfg_interleave,
    input logic       [   SisoIdW-1:0]              cfg_lane_base,
    input code_e                                    cfg_code,
    input arp_seed_t                                cfg_arp,
    input logic                                     cmd_init,
    input logic                                     cmd_load,
    input logic                                     cmd_forward,
    input logic                                     cmd_backward,
    // The step count is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input qpp_state_t                               state_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [      RowW-1:0]              row_odd,
    input logic       [     Lanes-1:0][SisoIdW-1:0] sub_odd,
    input logic       [        KW-1:0]              arp_rem_q,
    input logic       [     Lanes-1:0][SisoIdW-1:0] arp_lane_q
);

  logic checks_on;
  logic lte_code;
  logic updated_q;
  logic arp_updated_q;
  logic [LaneCountW-1:0] p_q;
  logic [KW-1:0] m_q;
  logic [SisoIdW-1:0] lane_base_q;
  logic any_cmd;
  logic state_in_range;

  assign any_cmd  = cmd_init || cmd_load || cmd_forward || cmd_backward;
  assign lte_code = (cfg_code == CODE_LTE);

  // Range of the state just written, against the P and M it was written with
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
      updated_q <= 1'b0;
      arp_updated_q <= 1'b0;
      p_q <= '0;
      m_q <= '0;
      lane_base_q <= '0;
    end else begin
      checks_on <= 1'b1;
      updated_q <= any_cmd && lte_code;
      arp_updated_q <= any_cmd && !lte_code;
      if (any_cmd) begin
        p_q <= cfg_p;
        m_q <= cfg_m;
        lane_base_q <= cfg_lane_base;
      end
    end
  end

  always_comb begin
    state_in_range = (state_q.rem < m_q) && (state_q.delta_r < m_q) &&
        (int'(state_q.delta_q) < int'(p_q));
    for (int lane = 0; lane < Lanes; lane++) begin
      if (int'(lane_base_q) + lane < int'(p_q) && int'(state_q.lane_q[lane]) >= int'(p_q)) begin
        state_in_range = 1'b0;
      end
    end
  end

  // Odd step, one plain step ahead of the even step
  // The odd registers follow the configuration one cycle late, so we check them
  // only while the configuration holds and the state is in range.
  logic odd_checkable;
  logic odd_match;
  int   odd_sum;

  always_comb begin
    odd_checkable = (cfg_p >= 1) && (int'(cfg_p) <= SisoMax) && (cfg_m != 0) &&
        (state_q.rem < cfg_m) && (state_q.delta_r < cfg_m) &&
        (int'(state_q.delta_q) < int'(cfg_p));
    odd_sum = int'(state_q.rem) + int'(state_q.delta_r);
    if (odd_sum >= int'(cfg_m)) odd_sum -= int'(cfg_m);
    odd_match = (int'(row_odd) == odd_sum / 2);
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic int odd_quotient = 0;
      automatic int block_lane = int'(cfg_lane_base) + lane;
      automatic int lane_c = 0;
      if (cfg_interleave && block_lane < SisoMax) lane_c = int'(cfg_seed.lane_c[block_lane]);
      if (block_lane < int'(cfg_p)) begin
        if (int'(state_q.lane_q[lane]) >= int'(cfg_p) || lane_c >= int'(cfg_p)) begin
          odd_checkable = 1'b0;
        end
        odd_quotient = int'(state_q.lane_q[lane]) + int'(state_q.delta_q) + lane_c +
            ((int'(state_q.rem) + int'(state_q.delta_r) >= int'(cfg_m)) ? 1 : 0);
        while (odd_quotient >= int'(cfg_p)) odd_quotient -= int'(cfg_p);
        if (int'(sub_odd[lane]) != odd_quotient) odd_match = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on) $stable(
      {cfg_p, cfg_m, cfg_seed, cfg_interleave, cfg_lane_base, cfg_code}
  ) && lte_code && odd_checkable |-> odd_match)
  else $error("address unit odd step does not follow the even step");

  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(
      {cmd_init, cmd_load, cmd_forward, cmd_backward}
  ))
  else $error("more than one address unit command");

  assert property (@(posedge clk) disable iff (!checks_on)
                   any_cmd |-> (cfg_p >= 1) && (int'(cfg_p) <= SisoMax) && !cfg_m[0] &&
                   (int'(cfg_p) * int'(cfg_m) == int'(cfg_k)))
  else $error("address unit command with an inconsistent K, P or M");

  // The block constants inside the unit trail the configuration by one cycle
  assert property (@(posedge clk) disable iff (!checks_on)
                   cmd_load || cmd_forward || cmd_backward |->
                   $stable(
      {cfg_p, cfg_m, cfg_seed, cfg_interleave, cfg_lane_base, cfg_code, cfg_arp}
  ))
  else $error("address unit stepped in the first cycle of a new configuration");

  assert property (@(posedge clk) disable iff (!checks_on) updated_q |-> state_in_range)
  else $error("address unit state out of range");

  // ARP mode: sub-blocks of 4 couples or more, seeds and state below M and P
  logic arp_seed_in_range;
  logic arp_state_in_range;

  always_comb begin
    arp_seed_in_range = (cfg_m[1:0] == 2'b00);
    if (cfg_interleave) begin
      for (int c = 0; c < 4; c++) begin
        if (KW'(cfg_arp.increment_r[c]) >= cfg_m) arp_seed_in_range = 1'b0;
        if (int'(cfg_arp.increment_q[c]) >= int'(cfg_p)) arp_seed_in_range = 1'b0;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        automatic int block_lane = int'(cfg_lane_base) + lane;
        if (block_lane < int'(cfg_p) && int'(cfg_arp.lane_q0[block_lane]) >= int'(cfg_p)) begin
          arp_seed_in_range = 1'b0;
        end
      end
    end
    arp_state_in_range = (arp_rem_q < m_q);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (int'(lane_base_q) + lane < int'(p_q) && int'(arp_lane_q[lane]) >= int'(p_q)) begin
        arp_state_in_range = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
                   any_cmd && !lte_code |-> arp_seed_in_range)
  else $error("address unit ARP command with M not a multiple of 4 or a seed out of range");

  assert property (@(posedge clk) disable iff (!checks_on) arp_updated_q |-> arp_state_in_range)
  else $error("address unit ARP state out of range");

endmodule

bind mct_qpp_agu mct_qpp_agu_checker #(.Lanes(Lanes)) u_qpp_agu_checker (.*);
