// Boundary store for the window-end betas and lane-start alphas
//
// A block on context j keeps its values in the G banks of its group from B = j·E on.
// The beta that window w of lane b leaves at its start is index n = w·P + b of its
// constituent, in bank B + n mod G at word floor(n/G), and window w-1 reads it back in
// the next iteration of that constituent. Window-0 betas and lane-end alphas wait in
// pending registers until the block's half-iteration ends, so every lane reads the
// previous iteration's values in whatever pass it runs. Every context has its own read
// pipeline, result FIFOs and commit, and the lane networks work on each group alone.
module mct_bnd_store
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso  = SisoMax,
    localparam int unsigned Segments = pack_segments(NumSiso)
) (
    input logic clk,
    input logic rst_n,

    // Blocks and their groups
    input dec_cfg_t [Segments-1:0] ctx_cfg,
    input logic [Segments-1:0][SegmentW-1:0] seg_ctx,
    input logic [Segments-1:0] seg_owned,
    input logic [NumSiso-1:0] fence_mask,
    input logic [NumSiso-1:0][LaneCountW-1:0] engine_rank,

    // Window starts in the read pipelines
    input logic [Segments-1:0] rd_valid,
    input issue_t [Segments-1:0] rd_issue,
    input logic [Segments-1:0][1:0][NumStates-1:0][MetricW-1:0] tail_beta,
    output logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] init_alpha,
    output logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] init_beta,

    // Engine results
    input logic [NumSiso-1:0] out_beta_valid,
    input logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] out_beta,
    input logic [NumSiso-1:0] out_alpha_valid,
    input logic [NumSiso-1:0][NumStates-1:0][MetricW-1:0] out_alpha,

    output logic [Segments-1:0] idle
);

  localparam int unsigned SegmentSiso = NumSiso / Segments;
  localparam int unsigned SegmentBits = $clog2(SegmentSiso);
  localparam int unsigned CtxW = (Segments > 1) ? $clog2(Segments) : 1;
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
  typedef logic [GroupLogW-1:0] group_log_t;

  typedef struct packed {
    logic [WindowsW-1:0] window;
    logic [LaneCountW-1:0] pass_base;
    logic half;
    logic final_window;
  } window_info_t;

  typedef struct packed {logic [LaneCountW-1:0] pass_base;} lane_info_t;

  // A context's state as its segments see it
  typedef struct packed {
    group_log_t group_log;
    logic [LaneCountW-1:0] p;
    logic valid_s2;
    logic half_s2;
    index_t first_s2;
    issue_t issue_s4;
    bank_t beta_shift_s4;
    logic commit;
    logic commit_half;
    logic write_half;
    index_t write_first;
    logic lane_start;
    bank_t beta_write_shift;
    bank_t alpha_write_shift;
  } ctx_state_t;

  function automatic metrics_t known_state();
    metrics_t value;
    for (int state = 0; state < NumStates; state++) begin
      value[state] = (state == 0) ? '0 : KnownOther;
    end
    return value;
  endfunction

  // Banks of a group, less one
  function automatic bank_t group_span(group_log_t group_log);
    return bank_t'((SegmentSiso << group_log) - 1);
  endfunction

  // The P lanes of a row start at index row·P and fill consecutive banks of the group,
  // so a bank below the first one holds its lane in the next word
  function automatic logic [BankAddrW-1:0] word_of(index_t row_first, bank_t bank,
                                                   group_log_t group_log, logic half);
    bank_t span;
    span = group_span(group_log);
    return BankAddrW'(row_first >> (SegmentBits + int'(group_log))) +
        BankAddrW'((bank & span) < (bank_t'(row_first) & span)) +
        (half ? BankAddrW'(BankWords) : '0);
  endfunction

  function automatic logic lane_in_row(bank_t row_bank, bank_t bank, group_log_t group_log,
                                       logic [LaneCountW-1:0] lanes);
    return LaneCountW'(bank_t'(bank - row_bank) & group_span(group_log)) < lanes;
  endfunction

  // Engine results and the stored values
  logic [NumSiso-1:0] beta_scatter_valid;
  metrics_t [NumSiso-1:0] beta_scatter_data;
  logic [NumSiso-1:0] alpha_scatter_valid;
  metrics_t [NumSiso-1:0] alpha_scatter_data;
  metrics_t [NumSiso-1:0] beta_pending_q;
  metrics_t [NumSiso-1:0] alpha_pending_q;
  metrics_t [1:0][NumSiso-1:0] alpha_q;

  // Per context, and each segment's view of its owner
  ctx_state_t [Segments-1:0] ctx_state;
  logic [Segments-1:0] ctx_valid_s4;
  issue_t [Segments-1:0] ctx_issue_s4;
  logic [Segments-1:0] ctx_window_full;
  logic [Segments-1:0] ctx_window_empty;
  logic [Segments-1:0] ctx_lane_full;
  logic [Segments-1:0] ctx_lane_empty;
  logic [Segments-1:0] ctx_beta_event;
  logic [Segments-1:0] ctx_alpha_event;
  metrics_t [Segments-1:0][1:0] ctx_wrap_alpha;
  metrics_t [Segments-1:0][1:0] ctx_wrap_beta;
  ctx_state_t [Segments-1:0] segment_state;
  logic [Segments-1:0][CtxW-1:0] segment_ctx;

  for (genvar ctx = 0; ctx < Segments; ctx++) begin : g_ctx
    // Largest group this context can hold
    localparam int unsigned Reach = (ctx == 0) ? NumSiso : SegmentSiso * (ctx & -ctx);

    logic tail_biting;
    logic [LaneCountW-1:0] cfg_p;
    bank_t span;
    logic [NumSiso-1:0] engines;

    assign tail_biting = (ctx_cfg[ctx].code == CODE_DB);
    assign cfg_p = ctx_cfg[ctx].p;
    assign span = group_span(ctx_cfg[ctx].group_log);

    for (genvar engine = 0; engine < NumSiso; engine++) begin : g_engine
      assign engines[engine] = seg_owned[engine/SegmentSiso] &&
          (seg_ctx[engine/SegmentSiso] == SegmentW'(ctx));
    end

    // Read side: window w takes the beta that window w+1 left, or lane b+1's window 0
    logic valid_s2;
    logic valid_s3;
    logic valid_s4;
    issue_t issue_s2;
    issue_t issue_s3;
    issue_t issue_s4;
    logic [WindowsW-1:0] rd_row_s2;
    index_t rd_first_s2;
    bank_t beta_shift_s3;
    bank_t beta_shift_s4;

    assign rd_row_s2   = issue_s2.lane_last ? '0 : issue_s2.window + 1'b1;
    assign rd_first_s2 = index_t'(rd_row_s2) * index_t'(cfg_p);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s2 <= 1'b0;
        valid_s3 <= 1'b0;
        valid_s4 <= 1'b0;
      end else begin
        valid_s2 <= rd_valid[ctx];
        valid_s3 <= valid_s2;
        valid_s4 <= valid_s3;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_valid[ctx]) begin
        issue_s2 <= rd_issue[ctx];
      end
      if (valid_s2) begin
        issue_s3 <= issue_s2;
        beta_shift_s3 <= bank_t'(rd_first_s2) + bank_t'(issue_s2.pass_base) +
            bank_t'(issue_s2.lane_last);
      end
      if (valid_s3) begin
        issue_s4 <= issue_s3;
        beta_shift_s4 <= beta_shift_s3;
      end
    end

    // Window and lane bookkeeping for the results. The engines of a group give their
    // results in lockstep, so any valid among them is the context's result.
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
            window: rd_issue[ctx].window,
            pass_base: rd_issue[ctx].pass_base,
            half: rd_issue[ctx].half,
            final_window: rd_issue[ctx].final_window
        };
    assign lane_push = '{pass_base: rd_issue[ctx].pass_base};
    assign beta_event = |(out_beta_valid & engines);
    assign alpha_event = |(out_alpha_valid & engines);

    mct_fifo #(
        .Width($bits(window_info_t)),
        .Depth(WindowDepth)
    ) u_window_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (rd_valid[ctx]),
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
        .push     (rd_valid[ctx] && rd_issue[ctx].lane_last),
        .push_data(lane_push),
        .pop      (alpha_event),
        .head_data(lane_head),
        .empty    (lane_empty),
        .full     (lane_full),
        .count    (lane_level)
    );

    // The commit follows the last beta of a half-iteration by two cycles, once it is pending
    index_t wr_first;
    logic   beta_written_q;
    logic   alpha_written_q;
    logic   final_q;
    logic   commit;
    logic   commit_half;

    assign wr_first = index_t'(window_head.window) * index_t'(cfg_p);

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

    // Lane P-1 leaves its end alpha in bank B + P mod G, and lane 0 its first beta in bank B
    metrics_t [1:0] wrap_alpha_q;
    metrics_t [1:0] wrap_beta_q;
    metrics_t wrap_alpha;

    always_comb begin
      wrap_alpha = alpha_pending_q[ctx*SegmentSiso];
      for (int offset = 1; offset < Reach; offset++) begin
        if ((bank_t'(cfg_p) & span) == bank_t'(offset)) begin
          wrap_alpha = alpha_pending_q[ctx*SegmentSiso+offset];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (commit && tail_biting) begin
        wrap_alpha_q[commit_half] <= wrap_alpha;
        wrap_beta_q[commit_half]  <= beta_pending_q[ctx*SegmentSiso];
      end
    end

    assign ctx_state[ctx] = '{
            group_log: ctx_cfg[ctx].group_log,
            p: cfg_p,
            valid_s2: valid_s2,
            half_s2: issue_s2.half,
            first_s2: rd_first_s2,
            issue_s4: issue_s4,
            beta_shift_s4: beta_shift_s4,
            commit: commit,
            commit_half: commit_half,
            write_half: window_head.half,
            write_first: wr_first,
            lane_start: (window_head.window == '0),
            beta_write_shift: bank_t'(wr_first) + bank_t'(window_head.pass_base),
            alpha_write_shift: bank_t'(lane_head.pass_base) + 1'b1
        };
    assign ctx_valid_s4[ctx] = valid_s4;
    assign ctx_issue_s4[ctx] = issue_s4;
    assign ctx_wrap_alpha[ctx] = wrap_alpha_q;
    assign ctx_wrap_beta[ctx] = wrap_beta_q;
    assign ctx_window_full[ctx] = window_full;
    assign ctx_window_empty[ctx] = window_empty;
    assign ctx_lane_full[ctx] = lane_full;
    assign ctx_lane_empty[ctx] = lane_empty;
    assign ctx_beta_event[ctx] = beta_event;
    assign ctx_alpha_event[ctx] = alpha_event;

    assign idle[ctx] = window_empty && lane_empty && !beta_written_q && !alpha_written_q &&
        !final_q && !commit && !valid_s2 && !valid_s3 && !valid_s4;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_levels;
    assign unused_levels = ^{window_level, lane_level};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // A segment without a block sees an idle group of its own, with nothing valid
  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    assign segment_ctx[segment]   = CtxW'(seg_ctx[segment]);
    assign segment_state[segment] = seg_owned[segment] ? ctx_state[segment_ctx[segment]] : '0;
  end

  // Beta RAM ports
  logic [NumSiso-1:0] ram_wr_en;
  logic [NumSiso-1:0][BankAddrW-1:0] ram_wr_addr;
  metrics_t [NumSiso-1:0] ram_wr_data;
  logic [NumSiso-1:0] ram_rd_en_s3;
  logic [NumSiso-1:0] ram_rd_en_s4;
  logic [NumSiso-1:0][BankAddrW-1:0] ram_rd_addr_s3;
  metrics_t [NumSiso-1:0] ram_rd_data_s4;

  // Bank reads of each group's row in stage 2
  logic [NumSiso-1:0] bank_rd_valid_s2;
  logic [NumSiso-1:0] bank_rd_en_s2;
  logic [NumSiso-1:0][BankAddrW-1:0] bank_rd_addr_s2;

  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_rd_bank
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_state_t owner;
    /* verilator lint_on UNUSEDSIGNAL */

    assign owner = segment_state[bank/SegmentSiso];
    assign bank_rd_valid_s2[bank] = owner.valid_s2;
    assign bank_rd_en_s2[bank] = owner.valid_s2 && lane_in_row(
        bank_t'(owner.first_s2), bank_t'(bank), owner.group_log, owner.p
    );
    assign bank_rd_addr_s2[bank] = word_of(
        owner.first_s2, bank_t'(bank), owner.group_log, owner.half_s2
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_rd_en_s3 <= '0;
      ram_rd_en_s4 <= '0;
    end else begin
      ram_rd_en_s3 <= bank_rd_en_s2;
      ram_rd_en_s4 <= ram_rd_en_s3;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumSiso; bank++) begin
      if (bank_rd_valid_s2[bank]) begin
        ram_rd_addr_s3[bank] <= bank_rd_addr_s2[bank];
      end
    end
  end

  // Network controls of every segment, from its owner
  group_log_t [Segments-1:0] net_group_log;
  bank_t [Segments-1:0] beta_gather_shift;
  bank_t [Segments-1:0] alpha_gather_shift;
  bank_t [Segments-1:0] beta_scatter_shift;
  bank_t [Segments-1:0] alpha_scatter_shift;

  for (genvar segment = 0; segment < Segments; segment++) begin : g_net_control
    assign net_group_log[segment] = segment_state[segment].group_log;
    assign beta_gather_shift[segment] = segment_state[segment].beta_shift_s4;
    assign alpha_gather_shift[segment] = bank_t'(segment_state[segment].issue_s4.pass_base);
    assign beta_scatter_shift[segment] = segment_state[segment].beta_write_shift;
    assign alpha_scatter_shift[segment] = segment_state[segment].alpha_write_shift;
  end

  // Gathers to the engines. They take the lane map from the live fence mask in stage 4,
  // which holds because a group's mask only changes with its pipeline drained.
  logic [NumSiso-1:0] beta_gather_valid;
  metrics_t [NumSiso-1:0] beta_gather_data;
  logic [NumSiso-1:0] alpha_gather_valid;
  metrics_t [NumSiso-1:0] alpha_gather_data;
  metrics_t [NumSiso-1:0] alpha_committed;

  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_alpha_half
    assign alpha_committed[bank] = alpha_q[segment_state[bank/SegmentSiso].issue_s4.half][bank];
  end

  mct_lane_net #(
      .N        (NumSiso),
      .Segments (Segments),
      .GroupLogW(GroupLogW),
      .Width    (MetricsW),
      .Scatter  (1'b0)
  ) u_beta_gather (
      .fence_mask(fence_mask),
      .group_log (net_group_log),
      .shift     (beta_gather_shift),
      .in_valid  (ram_rd_en_s4),
      .in_data   (ram_rd_data_s4),
      .out_valid (beta_gather_valid),
      .out_data  (beta_gather_data)
  );

  mct_lane_net #(
      .N        (NumSiso),
      .Segments (Segments),
      .GroupLogW(GroupLogW),
      .Width    (MetricsW),
      .Scatter  (1'b0)
  ) u_alpha_gather (
      .fence_mask(fence_mask),
      .group_log (net_group_log),
      .shift     (alpha_gather_shift),
      .in_valid  ('1),
      .in_data   (alpha_committed),
      .out_valid (alpha_gather_valid),
      .out_data  (alpha_gather_data)
  );

  // Start values. The LTE code starts lane 0 in the known state and ends the trellis on the
  // tails, the duo-binary code wraps. Every value of a previous iteration is zero in a first one.
  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_init
    localparam int unsigned Segment = engine / SegmentSiso;

    /* verilator lint_off UNUSEDSIGNAL */
    issue_t issue_s4;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LaneCountW-1:0] cfg_p;
    logic tail_biting;
    metrics_t tail;
    metrics_t wrap_alpha;
    metrics_t wrap_beta;
    logic [LaneCountW-1:0] lane_s4;

    assign issue_s4 = segment_state[Segment].issue_s4;
    assign cfg_p = segment_state[Segment].p;
    assign tail_biting = (ctx_cfg[segment_ctx[Segment]].code == CODE_DB);
    assign tail = tail_beta[segment_ctx[Segment]][issue_s4.half];
    assign wrap_alpha = ctx_wrap_alpha[segment_ctx[Segment]][issue_s4.half];
    assign wrap_beta = ctx_wrap_beta[segment_ctx[Segment]][issue_s4.half];
    assign lane_s4 = issue_s4.pass_base + engine_rank[engine];

    always_comb begin
      if (issue_s4.lane_last && (lane_s4 == cfg_p - 1'b1) && !tail_biting) begin
        init_beta[engine] = tail;
      end else if (issue_s4.zero_bnd) begin
        init_beta[engine] = '0;
      end else if (issue_s4.lane_last && (lane_s4 == cfg_p - 1'b1)) begin
        init_beta[engine] = wrap_beta;
      end else begin
        init_beta[engine] = beta_gather_data[engine];
      end

      if ((lane_s4 == '0) && !tail_biting) begin
        init_alpha[engine] = known_state();
      end else if (issue_s4.zero_bnd) begin
        init_alpha[engine] = '0;
      end else if (lane_s4 == '0) begin
        init_alpha[engine] = wrap_alpha;
      end else begin
        init_alpha[engine] = alpha_gather_data[engine];
      end
    end
  end

  // Beta scatter to bank B + (w·P + b) mod G, written in the cycle the engines give it
  mct_lane_net #(
      .N        (NumSiso),
      .Segments (Segments),
      .GroupLogW(GroupLogW),
      .Width    (MetricsW),
      .Scatter  (1'b1)
  ) u_beta_scatter (
      .fence_mask(fence_mask),
      .group_log (net_group_log),
      .shift     (beta_scatter_shift),
      .in_valid  (out_beta_valid),
      .in_data   (out_beta),
      .out_valid (beta_scatter_valid),
      .out_data  (beta_scatter_data)
  );

  mct_lane_net #(
      .N        (NumSiso),
      .Segments (Segments),
      .GroupLogW(GroupLogW),
      .Width    (MetricsW),
      .Scatter  (1'b1)
  ) u_alpha_scatter (
      .fence_mask(fence_mask),
      .group_log (net_group_log),
      .shift     (alpha_scatter_shift),
      .in_valid  (out_alpha_valid),
      .in_data   (out_alpha),
      .out_valid (alpha_scatter_valid),
      .out_data  (alpha_scatter_data)
  );

  // Lane-boundary values wait here until their block's half-iteration ends
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumSiso; bank++) begin
      if (beta_scatter_valid[bank] && segment_state[bank/SegmentSiso].lane_start) begin
        beta_pending_q[bank] <= beta_scatter_data[bank];
      end
      if (alpha_scatter_valid[bank]) begin
        alpha_pending_q[bank] <= alpha_scatter_data[bank];
      end
      if (segment_state[bank/SegmentSiso].commit) begin
        alpha_q[segment_state[bank/SegmentSiso].commit_half][bank] <= alpha_pending_q[bank];
      end
    end
  end

  // Window 0 of lane b is index b, so the commit writes word 0 of the group's first P banks
  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_bank
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_state_t owner;
    /* verilator lint_on UNUSEDSIGNAL */

    assign owner = segment_state[bank/SegmentSiso];

    always_comb begin
      if (owner.commit) begin
        ram_wr_en[bank]   = LaneCountW'(bank_t'(bank) & group_span(owner.group_log)) < owner.p;
        ram_wr_addr[bank] = owner.commit_half ? BankAddrW'(BankWords) : '0;
        ram_wr_data[bank] = beta_pending_q[bank];
      end else begin
        ram_wr_en[bank] = beta_scatter_valid[bank] && !owner.lane_start;
        ram_wr_addr[bank] =
            word_of(owner.write_first, bank_t'(bank), owner.group_log, owner.write_half);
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

  /* verilator lint_off UNUSEDSIGNAL */
  // Gather valids and FIFO flags are for the checker, and a block uses only a few fields
  // of its context
  logic unused_inputs;
  assign unused_inputs = ^{beta_gather_valid, alpha_gather_valid, ctx_cfg, seg_ctx, ctx_valid_s4,
                           ctx_window_full, ctx_window_empty, ctx_lane_full, ctx_lane_empty,
                           ctx_beta_event, ctx_alpha_event, segment_state};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
