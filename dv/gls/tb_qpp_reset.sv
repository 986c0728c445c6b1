// Reset and X check of a mct_qpp_agu netlist in Icarus
`timescale 1ns / 10ps
module tb_qpp_reset #(
    parameter int Lanes = 16
);

  // Seeds and state are sized for the largest block whatever the lane count
  localparam int SisoMax = 16;
  localparam int SisoIdW = 4;
  localparam int KW = 13;
  localparam int RowW = 12;
  localparam int LaneCountW = 5;
  localparam int SeedW = 2 * SisoMax * SisoIdW + 2 * (SisoIdW + KW);
  localparam int StateW = 3 * KW + SisoIdW + SisoMax * SisoIdW;
  localparam int EncLanes = 8;
  localparam int DbNW = 12;
  localparam int ArpSeedW = SisoMax * SisoIdW + 4 * (SisoIdW + DbNW);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [KW-1:0] cfg_k = 13'd6144;
  logic [LaneCountW-1:0] cfg_p = 5'd16;
  logic [KW-1:0] cfg_m = 13'd384;
  logic [SeedW-1:0] cfg_seed = '0;
  logic cfg_interleave = 1'b0;
  // A unit narrower than the block serves its last lanes, as the last segment does
  logic [SisoIdW-1:0] cfg_lane_base = SisoIdW'(SisoMax - Lanes);
  logic cfg_code = 1'b0;
  logic [ArpSeedW-1:0] cfg_arp = '0;
  logic cmd_init = 1'b0;
  logic cmd_load = 1'b0;
  logic [StateW-1:0] load_state = '0;
  logic cmd_forward = 1'b0;
  logic cmd_backward = 1'b0;

  wire [StateW-1:0] state;
  wire [RowW-1:0] row_even;
  wire [RowW-1:0] row_odd;
  wire [Lanes*SisoIdW-1:0] sub_even;
  wire [Lanes*SisoIdW-1:0] sub_odd;
  wire couple_odd;
  wire [3:0] enc_couple_odd;

  int errors = 0;

  mct_qpp_agu dut (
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
      .enc_pos0      ({EncLanes * KW{1'b0}}),
      .enc_step0     ({EncLanes * KW{1'b0}}),
      .enc_grow      ({KW{1'b0}}),
      .state         (state),
      .row_even      (row_even),
      .row_odd       (row_odd),
      .sub_even      (sub_even),
      .sub_odd       (sub_odd),
      .couple_odd    (couple_odd),
      .enc_couple_odd(enc_couple_odd)
  );

  always #1 clk = ~clk;

  task automatic check(input string what, input logic known);
    if (!known) begin
      errors++;
      if (errors <= 10) $display("%0t: %s failed", $time, what);
    end
  endtask

  // The even step and the state are reset, the odd step only follows them
  task automatic check_reset_outputs();
    check("state known", !$isunknown(state));
    check("row_even known", !$isunknown(row_even));
    check("sub_even known", !$isunknown(sub_even));
    check("couple_odd known", !$isunknown(couple_odd));
  endtask

  task automatic check_outputs();
    check_reset_outputs();
    check("row_odd known", !$isunknown(row_odd));
    check("sub_odd known", !$isunknown(sub_odd));
  endtask

  initial begin
    repeat (4) @(negedge clk);
    check_reset_outputs();
    rst_n = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check_reset_outputs();
    end

    // Start a block in natural order and step it both ways
    cmd_init = 1'b1;
    @(negedge clk);
    cmd_init = 1'b0;
    check_outputs();
    cmd_forward = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    cmd_forward = 1'b0;
    check("step 16 after eight forward commands", state[StateW-1-:KW] === 13'd16);
    cmd_backward = 1'b1;
    repeat (8) begin
      @(negedge clk);
      check_outputs();
    end
    cmd_backward = 1'b0;
    check("step 0 after eight backward commands", state[StateW-1-:KW] === 13'd0);

    if (errors == 0) $display("PASS gls_reset.qpp");
    else $display("FAIL gls_reset.qpp: %0d checks failed", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
