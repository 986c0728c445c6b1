// Boundary store for the window-end betas and lane-start alphas
//
// The beta that window w of lane b leaves at its start is kept per constituent
// at index n = w·P + b, in bank n mod S at word n/S, and read back by window w-1
// in the next iteration of that constituent. Betas of window 0 and lane-end
// alphas are lane-boundary values: we hold them in pending registers until the
// last window of the half-iteration has given its beta, so every lane reads the
// previous iteration's values in whatever pass it runs. Start values come out
// three cycles after the window start is announced, with the engine inputs. A
// duo-binary block is tail-biting, so lane 0 starts from lane P-1's end alpha and
// lane P-1 ends on lane 0's first beta, both kept from the commit in wrap registers.
module mct_bnd_store
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax
) (
    input logic clk,
    input logic rst_n,

    input code_e cfg_code,
    input logic [LaneCountW-1:0] cfg_p,
    input logic [NumSiso-1:0] fence_mask,
    input logic [NumSiso-1:0][LaneCountW-1:0] engine_rank,

    // Window start in the read pipeline
    input logic rd_valid,
    input issue_t rd_issue,
    input logic [1:0][NumStates-1:0][MetricW-1:0] tail_beta,
    output logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] init_alpha,
    output logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] init_beta,

    // Engine results
    input logic [NumSiso-1:0] out_beta_valid,
    input logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] out_beta,
    input logic [NumSiso-1:0] out_alpha_valid,
    input logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] out_alpha,

    output logic idle
);

  localparam int unsigned BankBits = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int unsigned BankWords = bnd_words(NumSiso);
  localparam int unsigned Words = 2 * BankWords;
  localparam int unsigned BankAddrW = $clog2(Words);
  localparam int unsigned MetricsW = NumStates * MetricW;
  localparam int unsigned IndexW = WindowsW + LaneCountW;
  localparam int unsigned WindowDepth = 4;
  localparam int unsigned LaneDepth = 2;
  localparam logic [MetricW-1:0] KnownOther = MetricW'(-KnownStatePenalty);

  typedef logic [NumStates-1:0][MetricW-1:0] metrics_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [WindowsW-1:0] window;
    logic [LaneCountW-1:0] pass_base;
    logic half;
    logic final_window;
  } window_info_t;

  typedef struct packed {logic [LaneCountW-1:0] pass_base;} lane_info_t;

  function automatic metrics_t known_state();
    metrics_t value;
    for (int state = 0; state < NumStates; state++) begin
      value[state] = (state == 0) ? '0 : KnownOther;
    end
    return value;
  endfunction

  // The P lanes of a row start at index row·P and fill consecutive banks, so a
  // bank below the first one holds its lane in the next word
  function automatic logic [BankAddrW-1:0] word_of(index_t row_first, bank_t bank, logic half);
    return BankAddrW'(row_first >> BankBits) + BankAddrW'(bank < bank_t'(row_first)) +
        (half ? BankAddrW'(BankWords) : '0);
  endfunction

  function automatic logic lane_in_row(bank_t row_bank, bank_t bank, logic [LaneCountW-1:0] lanes);
    return LaneCountW'(bank_t'(bank - row_bank)) < lanes;
  endfunction

  // Beta RAM ports
  logic [NumSiso-1:0] ram_wr_en;
  logic [NumSiso-1:0][BankAddrW-1:0] ram_wr_addr;
  metrics_t [NumSiso-1:0] ram_wr_data;
  logic [NumSiso-1:0] ram_rd_en_s3;
  logic [NumSiso-1:0] ram_rd_en_s4;
  logic [NumSiso-1:0][BankAddrW-1:0] ram_rd_addr_s3;
  metrics_t [NumSiso-1:0] ram_rd_data_s4;

  // Read side: window w takes the beta that window w+1 left, or lane b+1's window 0
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  issue_t issue_s2;
  issue_t issue_s3;
  issue_t issue_s4;
  logic [WindowsW-1:0] rd_row_s2;
  index_t rd_first_s2;
  logic [NumSiso-1:0] bank_rd_en_s2;
  logic [NumSiso-1:0][BankAddrW-1:0] bank_rd_addr_s2;
  bank_t beta_shift_s3;
  bank_t beta_shift_s4;

  assign rd_row_s2   = issue_s2.lane_last ? '0 : issue_s2.window + 1'b1;
  assign rd_first_s2 = index_t'(rd_row_s2) * index_t'(cfg_p);

  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_rd_bank
    assign bank_rd_en_s2[bank]   = lane_in_row(bank_t'(rd_first_s2), bank_t'(bank), cfg_p);
    assign bank_rd_addr_s2[bank] = word_of(rd_first_s2, bank_t'(bank), issue_s2.half);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      ram_rd_en_s3 <= '0;
      ram_rd_en_s4 <= '0;
    end else begin
      valid_s2 <= rd_valid;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      ram_rd_en_s3 <= valid_s2 ? bank_rd_en_s2 : '0;
      ram_rd_en_s4 <= ram_rd_en_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      issue_s2 <= rd_issue;
    end
    if (valid_s2) begin
      issue_s3 <= issue_s2;
      ram_rd_addr_s3 <= bank_rd_addr_s2;
      beta_shift_s3 <= bank_t'(rd_first_s2) + bank_t'(issue_s2.pass_base) +
          bank_t'(issue_s2.lane_last);
    end
    if (valid_s3) begin
      issue_s4 <= issue_s3;
      beta_shift_s4 <= beta_shift_s3;
    end
  end

  // Gathers to the engines. They take the lane map from the live fence mask in
  // stage 4, which holds because the fence only changes with the pipeline drained.
  logic [NumSiso-1:0] beta_gather_valid;
  metrics_t [NumSiso-1:0] beta_gather_data;
  logic [NumSiso-1:0] alpha_gather_valid;
  metrics_t [NumSiso-1:0] alpha_gather_data;
  metrics_t [1:0][NumSiso-1:0] alpha_q;

  mct_lane_net #(
      .N      (NumSiso),
      .Width  (MetricsW),
      .Scatter(1'b0)
  ) u_beta_gather (
      .fence_mask(fence_mask),
      .shift     (beta_shift_s4),
      .in_valid  (ram_rd_en_s4),
      .in_data   (ram_rd_data_s4),
      .out_valid (beta_gather_valid),
      .out_data  (beta_gather_data)
  );

  mct_lane_net #(
      .N      (NumSiso),
      .Width  (MetricsW),
      .Scatter(1'b0)
  ) u_alpha_gather (
      .fence_mask(fence_mask),
      .shift     (bank_t'(issue_s4.pass_base)),
      .in_valid  ('1),
      .in_data   (alpha_q[issue_s4.half]),
      .out_valid (alpha_gather_valid),
      .out_data  (alpha_gather_data)
  );

  // Start values. The LTE code starts lane 0 in the known state and ends the trellis on the
  // tails, the duo-binary code wraps. Every value of a previous iteration is zero in a first one.
  metrics_t [1:0] wrap_alpha_q;
  metrics_t [1:0] wrap_beta_q;
  logic tail_biting;

  assign tail_biting = (cfg_code == CODE_DB);

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_init
    logic [LaneCountW-1:0] lane_s4;

    assign lane_s4 = issue_s4.pass_base + engine_rank[engine];

    always_comb begin
      if (issue_s4.lane_last && (lane_s4 == cfg_p - 1'b1) && !tail_biting) begin
        init_beta[engine] = tail_beta[issue_s4.half];
      end else if (issue_s4.zero_bnd) begin
        init_beta[engine] = '0;
      end else if (issue_s4.lane_last && (lane_s4 == cfg_p - 1'b1)) begin
        init_beta[engine] = wrap_beta_q[issue_s4.half];
      end else begin
        init_beta[engine] = beta_gather_data[engine];
      end

      if ((lane_s4 == '0) && !tail_biting) begin
        init_alpha[engine] = known_state();
      end else if (issue_s4.zero_bnd) begin
        init_alpha[engine] = '0;
      end else if (lane_s4 == '0) begin
        init_alpha[engine] = wrap_alpha_q[issue_s4.half];
      end else begin
        init_alpha[engine] = alpha_gather_data[engine];
      end
    end
  end

  // Window and lane bookkeeping for the results
  window_info_t window_push;
  window_info_t window_head;
  lane_info_t lane_push;
  lane_info_t lane_head;
  logic window_empty;
  logic window_full;
  logic [$clog2(WindowDepth+1)-1:0] window_level;
  logic lane_empty;
  logic lane_full;
  logic [$clog2(LaneDepth+1)-1:0] lane_level;
  logic beta_event;
  logic alpha_event;

  assign window_push = '{
          window: rd_issue.window,
          pass_base: rd_issue.pass_base,
          half: rd_issue.half,
          final_window: rd_issue.final_window
      };
  assign lane_push = '{pass_base: rd_issue.pass_base};
  assign beta_event = |out_beta_valid;
  assign alpha_event = |out_alpha_valid;

  mct_fifo #(
      .Width($bits(window_info_t)),
      .Depth(WindowDepth)
  ) u_window_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (rd_valid),
      .push_data(window_push),
      .pop      (beta_event),
      .head_data(window_head),
      .empty    (window_empty),
      .full     (window_full),
      .count    (window_level)
  );

  mct_fifo #(
      .Width($bits(lane_info_t)),
      .Depth(LaneDepth)
  ) u_lane_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (rd_valid && rd_issue.lane_last),
      .push_data(lane_push),
      .pop      (alpha_event),
      .head_data(lane_head),
      .empty    (lane_empty),
      .full     (lane_full),
      .count    (lane_level)
  );

  // Beta scatter to bank (w·P + b) mod S, written in the cycle the engines give it
  index_t wr_first;
  logic beta_lane_start;
  logic [NumSiso-1:0] beta_scatter_valid;
  metrics_t [NumSiso-1:0] beta_scatter_data;
  logic [NumSiso-1:0] alpha_scatter_valid;
  metrics_t [NumSiso-1:0] alpha_scatter_data;
  logic beta_written_q;
  logic alpha_written_q;
  logic final_q;
  logic commit;
  logic commit_half;

  assign wr_first = index_t'(window_head.window) * index_t'(cfg_p);
  assign beta_lane_start = (window_head.window == '0);

  mct_lane_net #(
      .N      (NumSiso),
      .Width  (MetricsW),
      .Scatter(1'b1)
  ) u_beta_scatter (
      .fence_mask(fence_mask),
      .shift     (bank_t'(wr_first) + bank_t'(window_head.pass_base)),
      .in_valid  (out_beta_valid),
      .in_data   (out_beta),
      .out_valid (beta_scatter_valid),
      .out_data  (beta_scatter_data)
  );

  mct_lane_net #(
      .N      (NumSiso),
      .Width  (MetricsW),
      .Scatter(1'b1)
  ) u_alpha_scatter (
      .fence_mask(fence_mask),
      .shift     (bank_t'(lane_head.pass_base) + 1'b1),
      .in_valid  (out_alpha_valid),
      .in_data   (out_alpha),
      .out_valid (alpha_scatter_valid),
      .out_data  (alpha_scatter_data)
  );

  // The commit follows the last beta of a half-iteration by two cycles, once it is pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_written_q <= 1'b0;
      alpha_written_q <= 1'b0;
      final_q <= 1'b0;
      commit <= 1'b0;
    end else begin
      beta_written_q <= beta_event;
      alpha_written_q <= alpha_event;
      final_q <= beta_event && window_head.final_window;
      commit <= final_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beta_event) begin
      commit_half <= window_head.half;
    end
  end

  // Lane-boundary values wait here until the half-iteration ends
  metrics_t [NumSiso-1:0] beta_pending_q;
  metrics_t [NumSiso-1:0] alpha_pending_q;

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumSiso; bank++) begin
      if (beta_scatter_valid[bank] && beta_lane_start) begin
        beta_pending_q[bank] <= beta_scatter_data[bank];
      end
      if (alpha_scatter_valid[bank]) begin
        alpha_pending_q[bank] <= alpha_scatter_data[bank];
      end
    end
    if (commit) begin
      alpha_q[commit_half] <= alpha_pending_q;
    end
  end

  // Lane P-1 leaves its end alpha in bank P mod S, and lane 0 its first beta in bank 0
  always_ff @(posedge clk) begin
    if (commit && tail_biting) begin
      wrap_alpha_q[commit_half] <= alpha_pending_q[bank_t'(cfg_p)];
      wrap_beta_q[commit_half]  <= beta_pending_q[0];
    end
  end

  // Window 0 of lane b is index b, so the commit writes word 0 of every bank below P
  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_bank
    always_comb begin
      if (commit) begin
        ram_wr_en[bank]   = LaneCountW'(bank) < cfg_p;
        ram_wr_addr[bank] = commit_half ? BankAddrW'(BankWords) : '0;
        ram_wr_data[bank] = beta_pending_q[bank];
      end else begin
        ram_wr_en[bank]   = beta_scatter_valid[bank] && !beta_lane_start;
        ram_wr_addr[bank] = word_of(wr_first, bank_t'(bank), window_head.half);
        ram_wr_data[bank] = beta_scatter_data[bank];
      end
    end

    mct_ram_1r1w #(
        .Words(Words),
        .Width(MetricsW)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en[bank]),
        .wr_addr(ram_wr_addr[bank]),
        .wr_data(ram_wr_data[bank]),
        .rd_en  (ram_rd_en_s3[bank]),
        .rd_addr(ram_rd_addr_s3[bank]),
        .rd_data(ram_rd_data_s4[bank])
    );
  end

  assign idle = window_empty && lane_empty && !beta_written_q && !alpha_written_q && !final_q &&
      !commit && !valid_s2 && !valid_s3 && !valid_s4;

  /* verilator lint_off UNUSEDSIGNAL */
  // Gather valids and the FIFO levels are for the checker
  logic unused_gather;
  assign unused_gather = ^{beta_gather_valid, alpha_gather_valid, window_full, window_level,
                           lane_full, lane_level, issue_s4};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
