// Miter of the address unit against M78, whose ARP registers also load in LTE mode
module mct_fv_m78
  import mct_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [        KW-1:0] cfg_k,
    input logic [LaneCountW-1:0] cfg_p,
    input logic [        KW-1:0] cfg_m,
    input qpp_seed_t             cfg_seed,
    input logic                  cfg_interleave,
    input logic [   SisoIdW-1:0] cfg_lane_base,
    input logic                  cfg_db,
    input arp_seed_t             cfg_arp,
    input logic                  cmd_init,
    input logic                  cmd_load,
    input qpp_state_t            load_state,
    input logic                  cmd_forward,
    input logic                  cmd_backward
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
  logic gold_couple_odd;
  logic gate_couple_odd;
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

  // ARP walk under way: an init or a load in ARP mode and no LTE cycle since.
  // The decoder and the encoder start every ARP walk so and take no ARP output
  // before, so the ARP outputs are compared only then.
  logic walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_q <= 1'b0;
    else walk_q <= cfg_db && (walk_q || cmd_init || cmd_load);
  end

  // LTE outputs always, ARP outputs and registers once a walk is under way
  logic lte_ok;
  logic arp_ok;
  logic arp_state_ok;

  assign lte_ok = cfg_db || (gold == gate);
  assign arp_ok = !cfg_db || !walk_q || ((gold == gate) && (gold_couple_odd == gate_couple_odd));
  assign arp_state_ok = !walk_q || ((u_gold_agu.arp_step_q == u_gate_agu.arp_step_q) &&
      (u_gold_agu.arp_rem_q == u_gate_agu.arp_rem_q) && (u_gold_agu.arp_lane_q == u_gate_agu.arp_lane_q));

  always_comb begin
    if (rst_n) begin
      assert (lte_ok);
      assert (arp_ok);
      assert (arp_state_ok);
    end
  end

endmodule
