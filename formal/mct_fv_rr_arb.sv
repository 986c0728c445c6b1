// Proof and simulation harness for mct_dma_rr_arb
module mct_fv_rr_arb #(
    parameter int unsigned Requesters = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  localparam int unsigned WaitW = $clog2(Requesters + 1);

  logic [Requesters-1:0] request;
  logic                  advance;
  logic [Requesters-1:0] grant;
  logic [Requesters-1:0] last_winner_q;
  logic [Requesters-1:0] others_won;
  logic [Requesters-1:0] waiting;
  logic [Requesters-1:0] served;

  // Requests and advance high three quarters of the time
  for (genvar i = 0; i < Requesters; i++) begin : g_request
    assign request[i] = stim[i] || stim[i+16];
  end
  assign advance = stim[32] || stim[33];

  mct_dma_rr_arb #(
      .Requesters(Requesters)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_winner_q <= '0;
    end else if (advance && (grant != '0)) begin
      last_winner_q <= grant;
    end
  end

  // Grants taken by others while a requester waits
  for (genvar i = 0; i < Requesters; i++) begin : g_wait
    logic [WaitW-1:0] waited_q;

    assign others_won[i] = advance && (grant != '0) && !grant[i];
    assign waiting[i] = request[i] && advance && !grant[i];
    assign served[i] = grant[i] || !request[i] || !advance;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited_q <= '0;
      end else if (!request[i] || (advance && grant[i])) begin
        waited_q <= '0;
      end else if (others_won[i]) begin
        waited_q <= waited_q + 1'b1;
      end
    end

`ifdef FORMAL
    a_wait :
    assert property (@(posedge clk) !rst_n || waited_q < WaitW'(Requesters));
`else
    a_wait :
    assert property (@(posedge clk) disable iff (!rst_n) waited_q < WaitW'(Requesters));
    // Sequences over several cycles use named signals, because inline
    // expressions in them never fired in our Verilator runs
    a_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting[i] [* Requesters - 1] |=> served[i]);
`endif
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_subset :
  assert property (@(posedge clk) !rst_n || (grant & ~request) == '0);
  a_onehot :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);
  a_busy :
  assert property (@(posedge clk) !rst_n || (grant != '0) == (request != '0));
  a_last_lowest :
  assert property (@(posedge clk)
      !rst_n || (request & ~last_winner_q) == '0 || (grant & last_winner_q) == '0);
`else
  a_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (grant != '0) == (request != '0));
  a_last_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request & ~last_winner_q) != '0 |-> (grant & last_winner_q) == '0);
`endif

endmodule
