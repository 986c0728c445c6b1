// Bank collision checks for mct_perm_net
module mct_perm_net_checker #(
    parameter int unsigned N       = 16,
    parameter bit          Scatter = 1'b0,
    parameter int unsigned SelW    = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [N-1:0]           in_valid,
    input logic [N-1:0][SelW-1:0] sel,
    input logic [N-1:0]           sel_valid
);

  // Active ports are the valid inputs when scattering, the valid outputs when gathering
  logic checks_on;
  logic [N-1:0] active;
  logic collision;
  logic out_of_range;

  assign active = Scatter ? in_valid : sel_valid;

  // Checks start one cycle after reset, from a flop, to keep rst_n purely asynchronous
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  always_comb begin
    collision = 1'b0;
    out_of_range = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (active[i] && (int'(sel[i]) >= N)) begin
        out_of_range = 1'b1;
      end
      for (int j = i + 1; j < N; j++) begin
        if (active[i] && active[j] && (sel[i] == sel[j])) begin
          collision = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on) !collision)
  else $error("two lanes address one bank");

  assert property (@(posedge clk) disable iff (!checks_on) !out_of_range)
  else $error("bank select beyond the network");

endmodule

bind mct_perm_net mct_perm_net_checker #(
    .N      (N),
    .Scatter(Scatter),
    .SelW   (SelW)
) u_perm_net_checker (.*);
