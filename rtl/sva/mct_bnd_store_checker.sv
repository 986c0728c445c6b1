// Lane networks, groups and bank reads of the boundary store
module mct_bnd_store_checker
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input dec_cfg_t [pack_segments(NumSiso)-1:0] ctx_cfg,
    input logic [pack_segments(NumSiso)-1:0][SegmentW-1:0] seg_ctx,
    input logic [pack_segments(NumSiso)-1:0] seg_owned,
    input logic [NumSiso-1:0] fence_mask,
    input logic [NumSiso-1:0][LaneCountW-1:0] engine_rank,
    input logic [pack_segments(NumSiso)-1:0] rd_valid,
    input issue_t [pack_segments(NumSiso)-1:0] rd_issue,
    input logic [pack_segments(NumSiso)-1:0] ctx_valid_s4,
    input issue_t [pack_segments(NumSiso)-1:0] ctx_issue_s4,
    input logic [pack_segments(NumSiso)-1:0] ctx_window_full,
    input logic [pack_segments(NumSiso)-1:0] ctx_window_empty,
    input logic [pack_segments(NumSiso)-1:0] ctx_lane_full,
    input logic [pack_segments(NumSiso)-1:0] ctx_lane_empty,
    input logic [pack_segments(NumSiso)-1:0] ctx_beta_event,
    input logic [pack_segments(NumSiso)-1:0] ctx_alpha_event,
    input logic [NumSiso-1:0] beta_gather_valid,
    input logic [NumSiso-1:0] out_beta_valid,
    input logic [NumSiso-1:0] beta_scatter_valid,
    input logic [NumSiso-1:0] out_alpha_valid,
    input logic [NumSiso-1:0] alpha_scatter_valid,
    input logic [NumSiso-1:0] ram_rd_en_s4,
    input logic [NumSiso-1:0][$clog2(2*bnd_words(NumSiso))-1:0] ram_rd_addr_s3
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Segments = pack_segments(NumSiso);
  localparam int unsigned SegmentSiso = NumSiso / Segments;
  localparam int unsigned CtxW = (Segments > 1) ? $clog2(Segments) : 1;

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  // Engines of each context's group, and of no group
  logic [Segments-1:0][NumSiso-1:0] group_engines;
  logic [NumSiso-1:0] free_engines;
  logic [Segments-1:0] segment_aligned;

  always_comb begin
    for (int ctx = 0; ctx < Segments; ctx++) begin
      for (int engine = 0; engine < NumSiso; engine++) begin
        group_engines[ctx][engine] = seg_owned[engine/SegmentSiso] &&
            (seg_ctx[engine/SegmentSiso] == SegmentW'(ctx));
      end
    end
    for (int engine = 0; engine < NumSiso; engine++) begin
      free_engines[engine] = !seg_owned[engine/SegmentSiso];
    end

    // An owned segment lies inside the aligned group of its context's block
    for (int segment = 0; segment < Segments; segment++) begin
      int unsigned owner;
      int unsigned size;
      owner = int'(CtxW'(seg_ctx[segment]));
      size = 1 << ctx_cfg[owner].group_log;
      segment_aligned[segment] = !seg_owned[segment] ||
          ((owner % size == 0) && (segment >= owner) && (segment < owner + size));
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on) segment_aligned == '1)
  else $error("a segment lies outside the aligned group of its block");

  // Every engine that takes a stored beta takes it from a bank read for its own block
  logic [NumSiso-1:0] beta_from_bank;

  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      int unsigned owner;
      logic [LaneCountW-1:0] lane;
      logic [LaneCountW-1:0] lanes;
      owner = int'(CtxW'(seg_ctx[engine/SegmentSiso]));
      lane = ctx_issue_s4[owner].pass_base + engine_rank[engine];
      lanes = ctx_cfg[owner].p;
      beta_from_bank[engine] = seg_owned[engine/SegmentSiso] && ctx_valid_s4[owner] &&
          !fence_mask[engine] && (lane < lanes) && !ctx_issue_s4[owner].zero_bnd &&
          !(ctx_issue_s4[owner].lane_last && (lane == lanes - 1'b1));
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
                   (beta_from_bank & ~beta_gather_valid) == '0)
  else $error("an engine takes a beta from a bank that was not read");

  // Each engine that starts a window on a stored beta finds it in the bank and word of its
  // lane's index, counted here from the fence mask. Window w of lane b ends on index
  // n = (w + 1)·P + b, and the last window of a lane on index b + 1, which sits in bank
  // B + n mod G at word floor(n/G) of its constituent's half.
  localparam int unsigned BankWords = bnd_words(NumSiso);
  localparam int unsigned BankAddrW = $clog2(2 * BankWords);

  logic [NumSiso-1:0][BankAddrW-1:0] ram_rd_addr_s4;
  logic [NumSiso-1:0] beta_misread;

  always_ff @(posedge clk) ram_rd_addr_s4 <= ram_rd_addr_s3;

  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      int unsigned owner;
      int unsigned size;
      int unsigned base;
      int unsigned rank;
      int unsigned lane;
      int unsigned lanes;
      int unsigned index;
      int unsigned bank;
      int unsigned word;
      /* verilator lint_off UNUSEDSIGNAL */
      issue_t issue;
      /* verilator lint_on UNUSEDSIGNAL */
      owner = int'(CtxW'(seg_ctx[engine/SegmentSiso]));
      size  = SegmentSiso << ctx_cfg[owner].group_log;
      base  = owner * SegmentSiso;
      issue = ctx_issue_s4[owner];
      rank  = 0;
      for (int other = 0; other < NumSiso; other++) begin
        if ((other >= base) && (other < engine) && !fence_mask[other]) rank++;
      end
      lane = int'(issue.pass_base) + rank;
      lanes = int'(ctx_cfg[owner].p);
      index = issue.lane_last ? lane + 1 : (int'(issue.window) + 1) * lanes + lane;
      bank = base + index % size;
      word = index / size + (issue.half ? BankWords : 0);
      beta_misread[engine] = 1'b0;
      if (seg_owned[engine/SegmentSiso] && ctx_valid_s4[owner] && !fence_mask[engine] &&
          (lane < lanes) && !issue.zero_bnd && !(issue.lane_last && (lane == lanes - 1))) begin
        beta_misread[engine] = (bank >= NumSiso) || !ram_rd_en_s4[bank % NumSiso] ||
            (int'(ram_rd_addr_s4[bank%NumSiso]) != word);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on) beta_misread == '0)
  else $error("an engine's stored beta was not read from the bank and word of its lane");

  // The scatters of every group lose no value and keep it in the group
  for (genvar ctx = 0; ctx < Segments; ctx++) begin : g_ctx
    assert property (@(posedge clk) disable iff (!checks_on) $countones(
        out_beta_valid & ~fence_mask & group_engines[ctx]
    ) == $countones(
        beta_scatter_valid & group_engines[ctx]
    ))
    else $error("a beta of context %0d is lost or leaves its group in the scatter", ctx);

    assert property (@(posedge clk) disable iff (!checks_on) $countones(
        out_alpha_valid & ~fence_mask & group_engines[ctx]
    ) == $countones(
        alpha_scatter_valid & group_engines[ctx]
    ))
    else $error("an alpha of context %0d is lost or leaves its group in the scatter", ctx);

    // Result FIFOs
    assert property (@(posedge clk) disable iff (!checks_on)
                     !(rd_valid[ctx] && ctx_window_full[ctx] && !ctx_beta_event[ctx]))
    else $error("window FIFO of context %0d overflows", ctx);
    assert property (@(posedge clk) disable iff (!checks_on)
                     !(ctx_beta_event[ctx] && ctx_window_empty[ctx]))
    else $error("betas of context %0d without a window", ctx);
    assert property (@(posedge clk) disable iff (!checks_on)
        !(rd_valid[ctx] && rd_issue[ctx].lane_last && ctx_lane_full[ctx] &&
          !ctx_alpha_event[ctx]))
    else $error("lane FIFO of context %0d overflows", ctx);
    assert property (@(posedge clk) disable iff (!checks_on)
                     !(ctx_alpha_event[ctx] && ctx_lane_empty[ctx]))
    else $error("alphas of context %0d without a lane", ctx);
  end

  assert property (@(posedge clk) disable iff (!checks_on)
                   ((beta_scatter_valid | alpha_scatter_valid) & free_engines) == '0)
  else $error("a scatter writes a bank that no block owns");

  // Tail-biting wraps in a later iteration of a duo-binary block, on any context
  logic [Segments-1:0] wrap_alpha_taken;
  logic [Segments-1:0] wrap_beta_taken;

  always_comb begin
    for (int ctx = 0; ctx < Segments; ctx++) begin
      wrap_alpha_taken[ctx] = ctx_valid_s4[ctx] && ctx_issue_s4[ctx].first &&
          (ctx_cfg[ctx].code == CODE_DB) && !ctx_issue_s4[ctx].zero_bnd &&
          (ctx_issue_s4[ctx].pass_base == '0) && ctx_issue_s4[ctx].lane_first;
      wrap_beta_taken[ctx] = ctx_valid_s4[ctx] && ctx_issue_s4[ctx].first &&
          (ctx_cfg[ctx].code == CODE_DB) && !ctx_issue_s4[ctx].zero_bnd &&
          ctx_issue_s4[ctx].lane_last && ctx_issue_s4[ctx].final_window;
    end
  end

  duo_binary_wrap_alpha :
  cover property (@(posedge clk) disable iff (!checks_on) wrap_alpha_taken != '0);
  duo_binary_wrap_beta :
  cover property (@(posedge clk) disable iff (!checks_on) wrap_beta_taken != '0);

endmodule

bind mct_bnd_store mct_bnd_store_checker #(.NumSiso(NumSiso)) u_bnd_store_checker (.*);
