// Derived values of an encode job
//
// We walk pi(x) one step a cycle for sixteen cycles, which gives the first eight
// interleaved positions and their steps of eight, and in the same cycles double
// 2·f2 six times and count ceil(Ncb/8R) by repeated addition. k0 then takes one
// small product, one wrap below Ncb, and a five-step restoring division by R
// to find its column and row. No divider is needed anywhere.
module mct_enc_setup
  import mct_pkg::*;
  import mct_enc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic       [  KW-1:0] start_k,
    input  logic       [  KW-1:0] start_f1,
    input  logic       [  KW-1:0] start_f2,
    input  logic       [NcbW-1:0] start_ncb,
    input  logic       [ RvW-1:0] start_rv,
    output logic                  busy,
    output logic                  done,
    output enc_setup_t            result
);

  localparam int unsigned WalkSteps = 2 * EncLanes;
  localparam int unsigned GrowDoublings = 6;
  localparam int unsigned DivideSteps = ColW;
  localparam int unsigned StepW = $clog2(WalkSteps);
  localparam int unsigned RepeatW = 4;
  localparam int unsigned FactorW = 7;
  localparam int unsigned SpanW = NcbW + 1;

  typedef enum logic [2:0] {
    S_IDLE,
    S_WALK,
    S_START,
    S_WRAP,
    S_SPLIT,
    S_DIVIDE
  } setup_state_e;

  function automatic logic [KW-1:0] add_mod(input logic [KW-1:0] a, input logic [KW-1:0] b,
                                            input logic [KW-1:0] k);
    logic [KW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, k}) ? KW'(sum - {1'b0, k}) : KW'(sum);
  endfunction

  function automatic logic [KW-1:0] sub_mod(input logic [KW-1:0] a, input logic [KW-1:0] b,
                                            input logic [KW-1:0] k);
    return (a >= b) ? a - b : a + k - b;
  endfunction

  setup_state_e state_q;
  logic [StepW-1:0] step_q;
  logic [KW-1:0] k_q;
  logic [RvW-1:0] rv_q;
  logic [KW-1:0] pos_q;
  logic [KW-1:0] delta_q;
  logic [KW-1:0] twice_f2_q;
  logic [KW-1:0] grow_q;
  enc_lanes_t first_q;
  enc_lanes_t step8_q;
  logic [SpanW-1:0] span_q;
  logic [RepeatW-1:0] repeat_q;
  logic [NcbW-1:0] k0_q;
  logic [NcbW-1:0] rest_q;
  logic [ColW-1:0] col_q;
  logic region_q;
  logic half_q;
  logic [RowsW-1:0] rows_q;
  logic [KW-1:0] kpi_q;
  logic [NdW-1:0] nd_q;
  logic [NcbW-1:0] ncb_q;

  // Geometry of the job
  logic [RowsW-1:0] rows;
  logic [KW-1:0] kpi;
  logic [NcbW-1:0] kw;
  logic [FactorW-1:0] factor;
  logic [NcbW-1:0] divisor;

  assign rows = RowsW'((start_k + KW'(35)) >> 5);
  assign kpi = KW'(rows) << 5;
  assign kw = (NcbW'(rows) << 6) + (NcbW'(rows) << 5);
  assign factor = FactorW'((FactorW'(repeat_q) * FactorW'(rv_q) + FactorW'(1)) << 1);
  assign divisor = NcbW'(rows_q) << step_q;

  assign busy = (state_q != S_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      step_q <= '0;
      done <= 1'b0;
      rows_q <= '0;
      kpi_q <= '0;
      nd_q <= '0;
      ncb_q <= '0;
      k_q <= '0;
      rv_q <= '0;
      pos_q <= '0;
      delta_q <= '0;
      twice_f2_q <= '0;
      grow_q <= '0;
      first_q <= '0;
      step8_q <= '0;
      span_q <= '0;
      repeat_q <= '0;
      k0_q <= '0;
      rest_q <= '0;
      col_q <= '0;
      region_q <= 1'b0;
      half_q <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q <= S_WALK;
            step_q <= '0;
            k_q <= start_k;
            rv_q <= start_rv;
            rows_q <= rows;
            kpi_q <= kpi;
            nd_q <= NdW'(kpi - start_k - KW'(4));
            ncb_q <= (start_ncb == '0) ? kw : start_ncb;
            pos_q <= '0;
            delta_q <= add_mod(start_f1, start_f2, start_k);
            twice_f2_q <= add_mod(start_f2, start_f2, start_k);
            grow_q <= add_mod(start_f2, start_f2, start_k);
            span_q <= '0;
            repeat_q <= '0;
          end
        end

        // pi(x + 1) = pi(x) + delta(x) and delta(x + 1) = delta(x) + 2·f2
        S_WALK: begin
          step_q  <= step_q + 1'b1;
          pos_q   <= add_mod(pos_q, delta_q, k_q);
          delta_q <= add_mod(delta_q, twice_f2_q, k_q);
          if (step_q < StepW'(EncLanes)) begin
            first_q[step_q[StepW-2:0]] <= pos_q;
          end else begin
            step8_q[step_q[StepW-2:0]] <= sub_mod(pos_q, first_q[step_q[StepW-2:0]], k_q);
          end
          if (step_q < StepW'(GrowDoublings)) begin
            grow_q <= add_mod(grow_q, grow_q, k_q);
          end
          if (span_q < SpanW'(ncb_q)) begin
            span_q   <= span_q + (SpanW'(rows_q) << 3);
            repeat_q <= repeat_q + 1'b1;
          end
          if (step_q == StepW'(WalkSteps - 1)) begin
            state_q <= S_START;
          end
        end

        S_START: begin
          k0_q <= NcbW'(rows_q) * NcbW'(factor);
          state_q <= S_WRAP;
        end

        // k0 stays below 2·Ncb for every valid Ncb, so one subtraction wraps it
        S_WRAP: begin
          if (k0_q >= ncb_q) begin
            k0_q <= k0_q - ncb_q;
          end
          state_q <= S_SPLIT;
        end

        // Parity positions are interleaved, two a row
        S_SPLIT: begin
          if (k0_q < NcbW'(kpi_q)) begin
            region_q <= 1'b0;
            half_q   <= 1'b0;
            rest_q   <= k0_q;
          end else begin
            region_q <= 1'b1;
            half_q   <= k0_q[0];
            rest_q   <= (k0_q - NcbW'(kpi_q)) >> 1;
          end
          col_q   <= '0;
          step_q  <= StepW'(DivideSteps - 1);
          state_q <= S_DIVIDE;
        end

        S_DIVIDE: begin
          if (rest_q >= divisor) begin
            rest_q <= rest_q - divisor;
            col_q[step_q[2:0]] <= 1'b1;
          end
          step_q <= step_q - 1'b1;
          if (step_q == '0) begin
            state_q <= S_IDLE;
            done <= 1'b1;
          end
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // The result holds from the done pulse until the next start
  always_comb begin
    result.rows = rows_q;
    result.kpi = kpi_q;
    result.nd = nd_q;
    result.ncb = ncb_q;
    result.qpp_pos = first_q;
    result.qpp_step = step8_q;
    result.qpp_grow = grow_q;
    result.walk.region = region_q;
    result.walk.col = col_q;
    result.walk.row = RowsW'(rest_q);
    result.walk.half = half_q;
    result.walk.n0 = k0_q - NcbW'(half_q);
  end

endmodule
