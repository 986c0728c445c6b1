// Proof and simulation harness for the walk start that the encoder's setup derives
module mct_fv_enc_setup
  import mct_pkg::*;
  import mct_enc_pkg::*;
  import mct_fv_walk_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  // Job drawn from stim, Ncb 0 standing for Kw
  logic [KW-1:0] job_k;
  logic [NcbW-1:0] job_ncb;
  logic [RvW-1:0] job_rv;
  logic [RowsW-1:0] job_rows;
  logic [NcbW-1:0] job_kw;
  logic [BlocksW-1:0] blocks;

  assign job_rows = rows_of(job_k);
  assign job_kw   = NcbW'(job_rows) * NcbW'(96);

`ifdef FORMAL
  // Validation admits the job, and the blocks count is the unique value that
  // satisfies its assumption below
  assign job_k   = stim[12:0];
  assign job_ncb = stim[27:13];
  assign job_rv  = stim[29:28];
  assign blocks  = stim[33:30];
`else
  always_comb begin
    job_k   = sim_k(stim[12:0]);
    job_ncb = (stim[36:34] == '0) ? '0 : sim_ncb(job_k, stim[27:13]);
    job_rv  = stim[29:28];
  end
`endif

  logic start;
  logic busy;
  logic done;
  enc_setup_t result;

  assign start = rst_n && stim[37] && stim[38];

  mct_enc_setup u_setup (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .start_k  (job_k),
      .start_f1 (KW'(stim[63:51])),
      .start_f2 (KW'(stim[50:39])),
      .start_ncb(job_ncb),
      .start_rv (job_rv),
      .busy     (busy),
      .done     (done),
      .result   (result)
  );

  // Job that setup took
  logic [  KW-1:0] k_q;
  logic [NcbW-1:0] ncb_q;
  logic [ RvW-1:0] rv_q;

  always_ff @(posedge clk) begin
    if (start && !busy) begin
      k_q   <= job_k;
      ncb_q <= job_ncb;
      rv_q  <= job_rv;
    end
  end

  // Expected values
  logic [RowsW-1:0] rows;
  logic [NcbW-1:0] ncb;
  walk_start_t expected;
  logic result_ok;

`ifndef FORMAL
  assign blocks = sim_blocks(rows, ncb);
`endif

  always_comb begin
    rows = rows_of(k_q);
    ncb = (ncb_q == '0) ? NcbW'(rows) * NcbW'(96) : ncb_q;
    expected = walk_start(rows, ncb, blocks, rv_q);

    result_ok = (result.rows == rows) && (result.kpi == KW'(rows) << 5) &&
        (result.ncb == ncb) && (expected.position < ncb) &&
        (result.walk.region == expected.region) &&
        (result.walk.half == (expected.region && expected.position[0])) &&
        (result.walk.n0 == expected.position - NcbW'(expected.region && expected.position[0])) &&
        (result.walk.row < rows) &&
        (IdxW'(result.walk.col) * IdxW'(rows) + IdxW'(result.walk.row) == expected.index);
  end

  // Setup's own registers against the job, state by state, so that induction
  // closes in a few steps. The state codes follow the order of setup_state_e.
  localparam logic [2:0] StateWalk = 3'd1;
  localparam logic [2:0] StateStart = 3'd2;
  localparam logic [2:0] StateWrap = 3'd3;
  localparam logic [2:0] StateSplit = 3'd4;
  localparam logic [2:0] StateDivide = 3'd5;

  logic [BlocksW-1:0] counted;
  logic [ColW:0] quotient;
  logic [4:0] below;
  logic state_ok;

  always_comb begin
    counted = (BlocksW'(u_setup.step_q) < blocks) ? BlocksW'(u_setup.step_q) : blocks;
    quotient = (ColW + 1)'(u_setup.col_q);
    below = 5'((1 << (u_setup.step_q + 1)) - 1);
    state_ok = !u_setup.busy ||
        (k_legal(k_q) &&
         ((ncb_q == '0) || ((ncb_q >= NcbW'(k_q)) && (ncb_q <= NcbW'(rows) * NcbW'(96)))) &&
         (u_setup.k_q == k_q) && (u_setup.rv_q == rv_q) && (u_setup.rows_q == rows) &&
         (u_setup.kpi_q == KW'(rows) << 5) && (u_setup.ncb_q == ncb));
    unique case (u_setup.state_q)
      StateWalk: begin
        state_ok = state_ok && (u_setup.repeat_q == 4'(counted)) &&
            (u_setup.span_q == (NcbW + 1)'(rows) * (NcbW + 1)'({counted, 3'b000}));
      end
      StateStart: begin
        state_ok = state_ok && (u_setup.repeat_q == 4'(blocks));
      end
      StateWrap: begin
        state_ok = state_ok && ((NcbW + FactorW)'(u_setup.k0_q) == expected.k0);
      end
      StateSplit: begin
        state_ok = state_ok && (u_setup.k0_q == expected.position);
      end
      StateDivide: begin
        state_ok = state_ok && (u_setup.step_q <= 4'd4) && (u_setup.k0_q == expected.position) &&
            (u_setup.region_q == expected.region) &&
            (u_setup.half_q == (expected.region && expected.position[0])) &&
            ((5'(u_setup.col_q) & below) == '0) &&
            ((IdxW + 1)'(quotient) * (IdxW + 1)'(rows) + (IdxW + 1)'(u_setup.rest_q) ==
             (IdxW + 1)'(expected.index)) &&
            ((IdxW + 6)'(u_setup.rest_q) < ((IdxW + 6)'(rows) << (u_setup.step_q + 1)));
      end
      default: ;
    endcase
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  always_comb begin
    if (start) begin
      assume (k_legal(job_k));
      assume (job_ncb == '0 || (job_ncb >= NcbW'(job_k) && job_ncb <= job_kw));
    end
    if (done || u_setup.busy) begin
      assume (blocks_match(rows, ncb, blocks));
    end
  end

  a_result :
  assert property (@(posedge clk) !rst_n || !done || result_ok);
  a_state :
  assert property (@(posedge clk) !rst_n || state_ok);
`else
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) !done || result_ok);
  a_state :
  assert property (@(posedge clk) disable iff (!rst_n) state_ok);
`endif

endmodule
