// Address unit with a gather network on the even half and a scatter network on the odd half
module tb_qpp
  import mct_pkg::*;
#(
    parameter  int unsigned Lanes = 16,
    parameter  int unsigned DataW = 16,
    localparam int unsigned SelW  = $clog2(Lanes)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic       [        KW-1:0]              cfg_k,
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
    output logic       [     Lanes-1:0][SisoIdW-1:0] sub_odd,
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
      .cmd_init      (cmd_init),
      .cmd_load      (cmd_load),
      .load_state    (load_state),
      .cmd_forward   (cmd_forward),
      .cmd_backward  (cmd_backward),
      .state         (state),
      .row_even      (row_even),
      .row_odd       (row_odd),
      .sub_even      (sub_even),
      .sub_odd       (sub_odd)
  );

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
