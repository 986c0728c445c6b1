// Lane networks and bank reads of the boundary store
module mct_bnd_store_checker
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input code_e cfg_code,
    input logic [LaneCountW-1:0] cfg_p,
    input logic [NumSiso-1:0] fence_mask,
    input logic [NumSiso-1:0][LaneCountW-1:0] engine_rank,
    input logic valid_s4,
    input issue_t issue_s4,
    input logic [NumSiso-1:0] beta_gather_valid,
    input logic [NumSiso-1:0] out_beta_valid,
    input logic [NumSiso-1:0] beta_scatter_valid,
    input logic [NumSiso-1:0] out_alpha_valid,
    input logic [NumSiso-1:0] alpha_scatter_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  // Every engine that takes a stored beta takes it from a bank read for it
  logic [NumSiso-1:0] beta_from_bank;

  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      logic [LaneCountW-1:0] lane;
      lane = issue_s4.pass_base + engine_rank[engine];
      beta_from_bank[engine] = valid_s4 && !fence_mask[engine] && (lane < cfg_p) &&
          !issue_s4.zero_bnd && !(issue_s4.lane_last && (lane == cfg_p - 1'b1));
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
                   (beta_from_bank & ~beta_gather_valid) == '0)
  else $error("an engine takes a beta from a bank that was not read");

  // The scatters lose no value
  assert property (@(posedge clk) disable iff (!checks_on) $countones(
      out_beta_valid & ~fence_mask
  ) == $countones(
      beta_scatter_valid
  ))
  else $error("two betas meet in the scatter");

  assert property (@(posedge clk) disable iff (!checks_on) $countones(
      out_alpha_valid & ~fence_mask
  ) == $countones(
      alpha_scatter_valid
  ))
  else $error("two alphas meet in the scatter");

  // Tail-biting wraps in a later iteration of a duo-binary block
  duo_binary_wrap_alpha :
  cover property (@(posedge clk) disable iff (!checks_on)
      valid_s4 && issue_s4.first && (cfg_code == CODE_DB) && !issue_s4.zero_bnd &&
      (issue_s4.pass_base == '0) &&
      issue_s4.lane_first);
  duo_binary_wrap_beta :
  cover property (@(posedge clk) disable iff (!checks_on)
      valid_s4 && issue_s4.first && (cfg_code == CODE_DB) && !issue_s4.zero_bnd &&
      issue_s4.lane_last &&
      issue_s4.final_window);

endmodule

bind mct_bnd_store mct_bnd_store_checker #(.NumSiso(NumSiso)) u_bnd_store_checker (.*);
