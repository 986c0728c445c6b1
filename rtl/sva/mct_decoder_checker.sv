// Lane map, bank selects, fence and window spacing of the decoder core
module mct_decoder_checker
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso  = SisoMax,
    localparam int unsigned BankBits = (NumSiso > 1) ? $clog2(NumSiso) : 1
) (
    input logic clk,
    input logic rst_n,

    // The checker reads a few fields of the shared structs
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_cfg_t cfg,
    input logic [NumSiso-1:0] fence_mask,
    input logic [NumSiso-1:0] engine_idle,
    input logic [NumSiso-1:0] engine_active,
    input logic [NumSiso-1:0] dec_regs_fence_ack,
    input logic [LaneCountW-1:0] unfenced_count,

    input logic valid_s1,
    input issue_t issue_s1,
    input logic [NumSiso-1:0][LaneCountW-1:0] lane_s1,
    input logic [NumSiso-1:0] active_s1,
    input logic [1:0][NumSiso-1:0][BankBits-1:0] sys_sel_s1,
    input logic [NumSiso-1:0][BankBits-1:0] par_sel_s1,

    input logic [NumSiso-1:0] out_valid,
    input logic [1:0][NumSiso-1:0][BankBits-1:0] wr_sel_w2,

    input logic   valid_s4,
    input issue_t issue_s4,
    input logic   swap_s4,
    input logic   swap_w2
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CycleW = 32;

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  // Lanes of a pass on distinct engines, all of the pass present
  logic lane_clash;
  logic bank_clash;
  logic write_clash;
  logic [LaneCountW:0] active_count;
  logic [LaneCountW:0] expected_count;

  always_comb begin
    lane_clash   = 1'b0;
    bank_clash   = 1'b0;
    write_clash  = 1'b0;
    active_count = '0;
    for (int a = 0; a < NumSiso; a++) begin
      if (active_s1[a]) active_count = active_count + 1'b1;
      for (int b = a + 1; b < NumSiso; b++) begin
        if (active_s1[a] && active_s1[b]) begin
          if (lane_s1[a] == lane_s1[b]) lane_clash = 1'b1;
          if (sys_sel_s1[0][a] == sys_sel_s1[0][b] || sys_sel_s1[1][a] == sys_sel_s1[1][b] ||
              par_sel_s1[a] == par_sel_s1[b]) begin
            bank_clash = 1'b1;
          end
        end
        if (out_valid[a] && out_valid[b] &&
            (wr_sel_w2[0][a] == wr_sel_w2[0][b] || wr_sel_w2[1][a] == wr_sel_w2[1][b])) begin
          write_clash = 1'b1;
        end
      end
    end
    expected_count = (({1'b0, issue_s1.pass_base} + {1'b0, unfenced_count}) > {1'b0, cfg.p}) ?
        {1'b0, cfg.p} - {1'b0, issue_s1.pass_base} : {1'b0, unfenced_count};
  end

  assert property (@(posedge clk) disable iff (!checks_on) valid_s1 |-> !lane_clash)
  else $error("two engines run one lane");

  assert property (@(posedge clk) disable iff (!checks_on)
      valid_s1 |-> (active_count == expected_count))
  else $error("pass does not cover its lanes");

  assert property (@(posedge clk) disable iff (!checks_on) valid_s1 |-> !bank_clash)
  else $error("two lanes read one bank");

  assert property (@(posedge clk) disable iff (!checks_on) !write_clash)
  else $error("two lanes write one bank");

  // The fence mask moves only under an idle array
  assert property (@(posedge clk) disable iff (!checks_on) $changed(
      fence_mask
  ) |-> $past(
      &engine_idle
  ))
  else $error("fence applied with windows in flight");

  // No fenced engine gets work once it has acknowledged
  assert property (@(posedge clk) disable iff (!checks_on)
      valid_s4 |-> !(|(engine_active & dec_regs_fence_ack)))
  else $error("fenced engine given work after its acknowledge");

  // Window spacing at the engine inputs
  logic [CycleW-1:0] cycle_q;
  logic [1:0][CycleW-1:0] end_q;
  logic [1:0][4:0] steps_q;
  logic [1:0] seen_q;
  logic [4:0] steps_s4;

  assign steps_s4 = issue_s4.lane_last ? cfg.last_window_r4 : 5'(WindowR4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      seen_q  <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (valid_s4 && issue_s4.last) begin
        end_q   <= {end_q[0], cycle_q};
        steps_q <= {steps_q[0], steps_s4};
        seen_q  <= {seen_q[0], 1'b1};
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      (valid_s4 && issue_s4.first && seen_q[0]) |->
      (cycle_q + CycleW'(steps_s4) >= end_q[0] + CycleW'(steps_q[0]) + 1'b1))
  else $error("window outputs would overlap the previous window");

  assert property (@(posedge clk) disable iff (!checks_on)
      (valid_s4 && issue_s4.first && seen_q[1]) |->
      (cycle_q >= end_q[1] + CycleW'(steps_q[1]) + 1'b1))
  else $error("window starts before the engine has room");

  // The level-1 swap belongs to constituent 2 of a duo-binary block
  assert property (@(posedge clk) disable iff (!checks_on)
      (valid_s4 && swap_s4) |-> (cfg.code == CODE_DB) && issue_s4.half)
  else $error("level-1 swap outside constituent 2 of a duo-binary block");

  assert property (@(posedge clk) disable iff (!checks_on)
      ((|out_valid) && swap_w2) |-> (cfg.code == CODE_DB))
  else $error("level-1 swap of a write outside a duo-binary block");

  // The engines take the code one cycle late, which is safe while they are idle at a commit
  assert property (@(posedge clk) disable iff (!checks_on) $changed(cfg.code) |-> (&engine_idle))
  else $error("code select changed while an engine was busy");

  duo_binary_read_swap :
  cover property (@(posedge clk) disable iff (!checks_on) valid_s4 && swap_s4);
  duo_binary_write_swap :
  cover property (@(posedge clk) disable iff (!checks_on) (|out_valid) && swap_w2);

endmodule

bind mct_decoder mct_decoder_checker #(.NumSiso(NumSiso)) u_decoder_checker (.*);
