// Registered N-by-N crossbar between lanes and banks
//
// In gather mode output i takes input sel[i]. In scatter mode input j goes to
// output sel[j], and an output is valid when some valid input targets it. The
// selects must never collide, which the bound checker asserts.
module mct_perm_net #(
    parameter int unsigned N       = 16,
    parameter int unsigned Width   = 8,
    parameter bit          Scatter = 1'b0,
    parameter int unsigned SelW    = (N > 1) ? $clog2(N) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [N-1:0]            in_valid,
    input  logic [N-1:0][Width-1:0] in_data,
    input  logic [N-1:0][ SelW-1:0] sel,
    input  logic [N-1:0]            sel_valid,
    output logic [N-1:0]            out_valid,
    output logic [N-1:0][Width-1:0] out_data
);

  logic [N-1:0] route_valid;
  logic [N-1:0][Width-1:0] route_data;

  if (Scatter) begin : g_scatter
    // Collisions are excluded, so an OR of the matching inputs is the mux
    always_comb begin
      route_valid = '0;
      route_data  = '0;
      for (int dest = 0; dest < N; dest++) begin
        for (int src = 0; src < N; src++) begin
          if (in_valid[src] && (sel[src] == SelW'(dest))) begin
            route_valid[dest] = 1'b1;
            route_data[dest]  = route_data[dest] | in_data[src];
          end
        end
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // The scatter network takes its valids from the inputs
    logic unused_sel_valid;
    assign unused_sel_valid = ^sel_valid;
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_gather
    always_comb begin
      for (int dest = 0; dest < N; dest++) begin
        route_valid[dest] = sel_valid[dest];
        route_data[dest]  = in_data[sel[dest]];
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // The gather network takes its valids from the selects
    logic unused_in_valid;
    assign unused_in_valid = ^in_valid;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      out_valid <= route_valid;
    end
  end

  for (genvar dest = 0; dest < N; dest++) begin : g_out
    always_ff @(posedge clk) begin
      if (route_valid[dest]) begin
        out_data[dest] <= route_data[dest];
      end
    end
  end

endmodule
