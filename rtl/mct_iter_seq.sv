// Pass, window and step sequencer of one half-iteration
//
// The lanes of a pass run in lockstep, one radix-4 step per cycle, through the
// windows of their sub-blocks. Before a pass whose first window is shorter
// than the last window of the previous pass we wait out the difference, so an
// engine never has two windows giving outputs at once. A new half-iteration
// may be started early, but its first step waits until its first memory read
// comes after the last write of the previous one.
module mct_iter_seq
  import mct_pkg::*;
  import mct_iter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input logic [LaneCountW-1:0] cfg_p,
    input logic [WindowsW-1:0] cfg_windows,
    input logic [4:0] cfg_last_r4,
    input logic [LaneCountW-1:0] unfenced_count,
    input logic half,
    input logic no_apr,
    input logic zero_bnd,

    output logic   issue_valid,
    output issue_t issue,
    output logic   agu_init,
    output logic   agu_forward,
    output logic   busy,
    output logic   done
);

  localparam int unsigned GapW = 6;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_INIT,
    SEQ_RUN
  } seq_state_e;

  seq_state_e state_q;
  logic [LaneCountW-1:0] pass_base_q;
  logic [WindowsW-1:0] window_q;
  logic [4:0] step_q;
  logic [GapW-1:0] gap_q;
  logic done_q;

  logic lane_last;
  logic [4:0] window_r4;
  logic last_step;
  logic [LaneCountW:0] next_base;
  logic more_passes;
  logic [4:0] first_r4;

  assign lane_last = (window_q == cfg_windows - 1'b1);
  assign window_r4 = lane_last ? cfg_last_r4 : 5'(WindowR4);
  assign first_r4 = (cfg_windows == WindowsW'(1)) ? cfg_last_r4 : 5'(WindowR4);
  assign last_step = (step_q == window_r4 - 1'b1);
  assign next_base = {1'b0, pass_base_q} + {1'b0, unfenced_count};
  assign more_passes = (next_base < {1'b0, cfg_p}) && !abort;

  assign issue_valid = (state_q == SEQ_RUN) && (gap_q == '0);
  assign issue = '{
          first: (step_q == '0),
          last: last_step,
          lane_first: (window_q == '0),
          lane_last: lane_last,
          final_window: lane_last && !more_passes,
          window: window_q,
          pass_base: pass_base_q,
          half: half,
          no_apr: no_apr,
          zero_bnd: zero_bnd
      };

  // The address units restart at step 0 for every pass
  assign agu_init = (state_q == SEQ_INIT) || (issue_valid && last_step && lane_last && more_passes);
  assign agu_forward = issue_valid && !(last_step && lane_last);

  // The gap counts down in every state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      pass_base_q <= '0;
      window_q <= '0;
      step_q <= '0;
      gap_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (gap_q != '0) gap_q <= gap_q - 1'b1;
      case (state_q)
        SEQ_IDLE: begin
          if (start) begin
            state_q <= SEQ_INIT;
            pass_base_q <= '0;
            window_q <= '0;
            step_q <= '0;
          end
        end
        SEQ_INIT: state_q <= SEQ_RUN;
        default: begin
          if (issue_valid && !last_step) begin
            step_q <= step_q + 1'b1;
          end else if (issue_valid) begin
            step_q <= '0;
            if (lane_last && more_passes) begin
              pass_base_q <= LaneCountW'(next_base);
              window_q <= '0;
              gap_q <= GapW'(cfg_last_r4 - first_r4);
            end else if (lane_last || abort) begin
              state_q <= SEQ_IDLE;
              done_q  <= 1'b1;
              gap_q   <= GapW'(ReadLatency + SisoOutLat - 2) + GapW'(window_r4);
            end else begin
              window_q <= window_q + 1'b1;
            end
          end
        end
      endcase
    end
  end

  assign busy = (state_q != SEQ_IDLE);
  assign done = done_q;

endmodule
