// Weighted round-robin over the eligible queues. The turn stays with a queue
// for up to its weight in acceptances, then passes to the next eligible queue
// in index order. Eligibility arrives registered, so after every acceptance we
// wait AcceptGap cycles until the context unit's new head state has come through.
module mct_regs_wrr
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [NumQueues-1:0]      eligible,
    input  logic [NumQueues-1:0][3:0] weight,
    output logic                      accept_valid,
    output logic [ QueueIdW-1:0]      accept_queue
);

  // Accept pulse, context update, input register and eligibility register
  // each take a cycle, and one more covers a context unit that reacts a cycle late.
  localparam int unsigned AcceptGap = 5;
  localparam int unsigned GapW = $clog2(AcceptGap + 1);
  localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  logic [QueueIdW-1:0] turn_q;
  logic [         3:0] used_q;
  logic [    GapW-1:0] gap_q;
  logic                accept_valid_q;
  logic [QueueIdW-1:0] accept_queue_q;

  logic                stay;
  logic                found;
  logic [QueueIdW-1:0] next_queue;
  logic [  QueueIdW:0] candidate;

  // Next eligible queue after the turn, the turn itself last
  always_comb begin
    found = 1'b0;
    next_queue = turn_q;
    candidate = '0;
    for (int step = NumQueues; step >= 1; step--) begin
      candidate = {1'b0, turn_q} + (QueueIdW + 1)'(step);
      if (candidate >= (QueueIdW + 1)'(NumQueues)) begin
        candidate = candidate - (QueueIdW + 1)'(NumQueues);
      end
      if (eligible[candidate[QueueSelW-1:0]]) begin
        found = 1'b1;
        next_queue = candidate[QueueIdW-1:0];
      end
    end
  end

  assign stay = eligible[turn_q[QueueSelW-1:0]] && (used_q < weight[turn_q[QueueSelW-1:0]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q         <= '0;
      used_q         <= '0;
      gap_q          <= '0;
      accept_valid_q <= 1'b0;
      accept_queue_q <= '0;
    end else begin
      accept_valid_q <= 1'b0;
      if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end else if (found) begin
        accept_valid_q <= 1'b1;
        gap_q <= GapW'(AcceptGap);
        if (stay) begin
          accept_queue_q <= turn_q;
          used_q <= used_q + 1'b1;
        end else begin
          accept_queue_q <= next_queue;
          turn_q <= next_queue;
          used_q <= 4'd1;
        end
      end
    end
  end

  assign accept_valid = accept_valid_q;
  assign accept_queue = accept_queue_q;

endmodule
