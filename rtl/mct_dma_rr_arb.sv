// Round-robin arbiter; the last winner has the lowest priority next time
module mct_dma_rr_arb #(
    parameter int unsigned Requesters = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [Requesters-1:0] request,
    input  logic                  advance,
    output logic [Requesters-1:0] grant
);

  logic [Requesters-1:0] last_q;
  logic [Requesters-1:0] mask;
  logic [Requesters-1:0] masked_request;
  logic [Requesters-1:0] masked_grant;
  logic [Requesters-1:0] plain_grant;

  // Requesters above the last winner
  assign mask           = ~((last_q << 1) - 1'b1);

  assign masked_request = request & mask;
  assign masked_grant   = masked_request & ~(masked_request - 1'b1);
  assign plain_grant    = request & ~(request - 1'b1);
  assign grant          = (masked_request != '0) ? masked_grant : plain_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (advance && (grant != '0)) begin
      last_q <= grant;
    end
  end

endmodule
