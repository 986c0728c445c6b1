// Interrupt coalescing, one count and one timer per queue
module mct_regs_irq
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       done_valid,
    input  logic [ QueueIdW-1:0]       done_queue,
    input  logic [NumQueues-1:0][ 7:0] count_threshold,
    input  logic [NumQueues-1:0][15:0] timer_units,
    output logic [NumQueues-1:0]       raise
);

  localparam int unsigned TimerW = 20;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic [       7:0] count_q;
    logic [TimerW-1:0] timer_q;
    logic              running_q;
    logic              raise_q;
    logic              done;
    logic              expire;
    logic              reach;

    assign done   = done_valid && (done_queue == QueueIdW'(q));
    assign expire = running_q && (timer_q == TimerW'(1));
    assign reach  = done && ((count_q + 1'b1) >= count_threshold[q]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q   <= '0;
        timer_q   <= '0;
        running_q <= 1'b0;
        raise_q   <= 1'b0;
      end else begin
        raise_q <= reach || expire;
        if (reach || expire) begin
          count_q   <= '0;
          running_q <= 1'b0;
        end else begin
          if (done) begin
            count_q <= count_q + 1'b1;
          end
          // The timer starts with the first completion after an interrupt
          if (done && (count_q == '0) && (timer_units[q] != '0)) begin
            running_q <= 1'b1;
            timer_q   <= {timer_units[q], 4'b0000};
          end else if (running_q) begin
            timer_q <= timer_q - 1'b1;
          end
        end
      end
    end

    assign raise[q] = raise_q;
  end

endmodule
