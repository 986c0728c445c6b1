// Address unit with a gather network on the even half and a scatter network on the odd half
module tb_qpp
  import mct_pkg::*;
#(
    parameter  int unsigned Lanes      = 16,
    parameter  int unsigned DataW      = 16,
    parameter  bit          ArpEncoder = 1'b1,
    localparam int unsigned SelW       = $clog2(Lanes),
    localparam int unsigned EncLanes   = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic       [        KW-1:0]              cfg_k,
    input  logic       [LaneCountW-1:0]              cfg_p,
    input  logic       [        KW-1:0]              cfg_m,
    input  qpp_seed_t                                cfg_seed,
    input  logic                                     cfg_interleave,
    input  logic       [   SisoIdW-1:0]              cfg_lane_base,
    input  code_e                                    cfg_code,
    input  arp_seed_t                                cfg_arp,
    input  logic                                     cmd_init,
    input  logic                                     cmd_load,
    input  qpp_state_t                               load_state,
    input  logic                                     cmd_forward,
    input  logic                                     cmd_backward,
    output qpp_state_t                               state,
    output logic       [      RowW-1:0]              row_even,
    output logic       [      RowW-1:0]              row_odd,
    output logic       [     Lanes-1:0][SisoIdW-1:0] sub_even,
    output logic       [     Lanes-1:0][SisoIdW-1:0] sub_odd,
    output logic                                     couple_odd,
    input  code_e                                    enc_cfg_code,
    input  logic       [        KW-1:0]              enc_cfg_k,
    input  arp_seed_t                                enc_cfg_arp,
    input  logic                                     enc_cmd_init,
    input  logic                                     enc_cmd_forward,
    output logic       [  EncLanes-1:0][     KW-1:0] enc_state,
    output logic       [           3:0]              enc_couple_odd,
    input  logic       [     Lanes-1:0]              lane_valid,
    input  logic       [     Lanes-1:0][  DataW-1:0] bank_data,
    input  logic       [     Lanes-1:0][  DataW-1:0] lane_data,
    output logic       [     Lanes-1:0]              gather_valid,
    output logic       [     Lanes-1:0][  DataW-1:0] gather_data,
    output logic       [     Lanes-1:0]              scatter_valid,
    output logic       [     Lanes-1:0][  DataW-1:0] scatter_data,
    output logic       [          15:0]              bank_words
);

  logic [Lanes-1:0][SelW-1:0] bank_even;
  logic [Lanes-1:0][SelW-1:0] bank_odd;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] lane_couple_odd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bank_words = 16'(ext_bank_words(Lanes));

  mct_qpp_agu #(
      .Lanes(Lanes)
  ) u_agu (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_k         (cfg_k),
      .cfg_p         (cfg_p),
      .cfg_m         (cfg_m),
      .cfg_seed      (cfg_seed),
      .cfg_interleave(cfg_interleave),
      .cfg_lane_base (cfg_lane_base),
      .cfg_code      (cfg_code),
      .cfg_arp       (cfg_arp),
      .cmd_init      (cmd_init),
      .cmd_load      (cmd_load),
      .load_state    (load_state),
      .cmd_forward   (cmd_forward),
      .cmd_backward  (cmd_backward),
      .state         (state),
      .row_even      (row_even),
      .row_odd       (row_odd),
      .sub_even      (sub_even),
      .sub_odd       (sub_odd),
      .couple_odd    (couple_odd),
      .enc_couple_odd(lane_couple_odd)
  );

  // Encoder mode on its own unit, left out of the gate-level run
  typedef logic [EncLanes-1:0][KW-1:0] enc_state_t;

  if (ArpEncoder) begin : g_encoder
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RowW-1:0] enc_row_even;
    logic [RowW-1:0] enc_row_odd;
    logic [SisoIdW-1:0] enc_sub_even;
    logic [SisoIdW-1:0] enc_sub_odd;
    logic enc_lane_odd;
    /* verilator lint_on UNUSEDSIGNAL */

    mct_qpp_agu #(
        .Lanes      (1),
        .EncoderMode(1'b1),
        .EncLanes   (EncLanes),
        .state_t    (enc_state_t)
    ) u_enc_agu (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_k         (enc_cfg_k),
        .cfg_p         (LaneCountW'(1)),
        .cfg_m         (enc_cfg_k),
        .cfg_seed      ('0),
        .cfg_interleave(1'b0),
        .cfg_code      (enc_cfg_code),
        .cfg_arp       (enc_cfg_arp),
        .cmd_init      (enc_cmd_init),
        .cmd_load      (1'b0),
        .load_state    ('0),
        .cmd_forward   (enc_cmd_forward),
        .cmd_backward  (1'b0),
        .enc_pos0      ('0),
        .enc_step0     ('0),
        .enc_grow      ('0),
        .state         (enc_state),
        .row_even      (enc_row_even),
        .row_odd       (enc_row_odd),
        .sub_even      (enc_sub_even),
        .sub_odd       (enc_sub_odd),
        .couple_odd    (enc_lane_odd),
        .enc_couple_odd(enc_couple_odd)
    );
  end else begin : g_no_encoder
    assign enc_state = '0;
    assign enc_couple_odd = '0;
  end

  // Bank of each lane, as the decoder forms it
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      bank_even[lane] = SelW'(row_even + RowW'(sub_even[lane]));
      bank_odd[lane]  = SelW'(row_odd + RowW'(sub_odd[lane]));
    end
  end

  mct_perm_net #(
      .N      (Lanes),
      .Width  (DataW),
      .Scatter(1'b0)
  ) u_gather (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ('1),
      .in_data  (bank_data),
      .sel      (bank_even),
      .sel_valid(lane_valid),
      .out_valid(gather_valid),
      .out_data (gather_data)
  );

  mct_perm_net #(
      .N      (Lanes),
      .Width  (DataW),
      .Scatter(1'b1)
  ) u_scatter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_valid),
      .in_data  (lane_data),
      .sel      (bank_odd),
      .sel_valid('0),
      .out_valid(scatter_valid),
      .out_data (scatter_data)
  );

endmodule
