// Proof and simulation harness for mct_regs_wrr
module mct_fv_regs_wrr
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  // Spacing of mct_regs_wrr between acceptances, and the largest weight
  localparam int unsigned AcceptGap = 5;
  localparam int unsigned WeightMax = 15;
  localparam int unsigned StarveMax = WeightMax * (NumQueues - 1);
  localparam int unsigned StarveW = $clog2(StarveMax + 2);

  logic [NumQueues-1:0]      eligible_q;
  logic [NumQueues-1:0][3:0] weight;
  logic                      accept_valid;
  logic [ QueueIdW-1:0]      accept_queue;

  // Eligibility flips now and then, and weights of 0 read as 1 as in the register file
  for (genvar q = 0; q < NumQueues; q++) begin : g_stimulus
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eligible_q[q] <= 1'b0;
      end else if (stim[q] && stim[q+8] && stim[q+16]) begin
        eligible_q[q] <= !eligible_q[q];
      end
    end
    assign weight[q] = (stim[32+4*q+:4] == '0) ? 4'd1 : stim[32+4*q+:4];
  end

  mct_regs_wrr #(
      .NumQueues(NumQueues)
  ) u_wrr (
      .clk         (clk),
      .rst_n       (rst_n),
      .eligible    (eligible_q),
      .weight      (weight),
      .accept_valid(accept_valid),
      .accept_queue(accept_queue)
  );

  // Inputs of the decision behind this cycle's acceptance
  logic [NumQueues-1:0]      decided_eligible_q;
  logic [NumQueues-1:0][3:0] decided_weight_q;
  logic [NumQueues-1:0]      accepted;
  logic                      contested;

  always_ff @(posedge clk) begin
    decided_eligible_q <= eligible_q;
    decided_weight_q   <= weight;
  end

  assign accepted  = accept_valid ? (NumQueues'(1) << accept_queue) : '0;
  assign contested = (decided_eligible_q & ~accepted) != '0;

  // Acceptances of one queue in a row while another queue was eligible
  logic [QueueIdW-1:0] run_queue_q;
  logic [         4:0] run_length_q;
  logic                run_continues;
  logic [         3:0] run_weight;

  assign run_continues = accept_valid && (accept_queue == run_queue_q) && contested;
  assign run_weight = decided_weight_q[accept_queue[$clog2(NumQueues)-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_queue_q  <= '0;
      run_length_q <= '0;
    end else if (accept_valid) begin
      run_queue_q  <= accept_queue;
      run_length_q <= run_continues ? run_length_q + 1'b1 : 5'(contested);
    end
  end

  // Cycles without an acceptance while some queue is eligible
  logic [2:0] waiting_q;
  logic       waiting;

  assign waiting = (eligible_q != '0) && !accept_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (!waiting) begin
      waiting_q <= '0;
    end else if (waiting_q != 3'd7) begin
      waiting_q <= waiting_q + 1'b1;
    end
  end

  // Acceptances of other queues while a queue stays eligible
  logic [NumQueues-1:0] starving;
  logic [NumQueues-1:0] starve_ok;

  for (genvar q = 0; q < NumQueues; q++) begin : g_starve
    logic [StarveW-1:0] passed_over_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over_q <= '0;
      end else if (!eligible_q[q] || accepted[q]) begin
        passed_over_q <= '0;
      end else if (accept_valid && passed_over_q != '1) begin
        passed_over_q <= passed_over_q + 1'b1;
      end
    end

    assign starving[q]  = eligible_q[q] && accept_valid && !accepted[q];
    assign starve_ok[q] = passed_over_q <= StarveW'(StarveMax);
  end

  logic accept_eligible;
  logic weight_ok;

  assign accept_eligible = !accept_valid || (decided_eligible_q & accepted) != '0;
  assign weight_ok = !run_continues || run_length_q < 5'(run_weight);

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_eligible :
  assert property (@(posedge clk) !rst_n || accept_eligible);
  a_weight :
  assert property (@(posedge clk) !rst_n || weight_ok);
  a_progress :
  assert property (@(posedge clk) !rst_n || waiting_q <= 3'(AcceptGap));
  a_starve :
  assert property (@(posedge clk) !rst_n || starve_ok == '1);
`else
  logic quiet;
  assign quiet = !accept_valid;

  a_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid |-> $past(
      eligible_q
  ) & (NumQueues'(1) << accept_queue));
  a_weight :
  assert property (@(posedge clk) disable iff (!rst_n) weight_ok);
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid |=> quiet [* AcceptGap]);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) waiting [* AcceptGap] |=> !waiting);
  a_starve :
  assert property (@(posedge clk) disable iff (!rst_n) starve_ok == '1);
`endif

endmodule
