// Lane map, bank ownership, fence and window spacing of the decoder core
module mct_decoder_checker
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso  = SisoMax,
    localparam int unsigned Segments = pack_segments(NumSiso),
    localparam int unsigned CtxW     = (Segments > 1) ? $clog2(Segments) : 1,
    localparam int unsigned BankBits = (NumSiso > 1) ? $clog2(NumSiso) : 1
) (
    input logic clk,
    input logic rst_n,

    // The checker reads a few fields of the shared structs
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_cfg_t [Segments-1:0] ctx_cfg,
    input logic [Segments-1:0][SegmentW-1:0] seg_ctx,
    input logic [Segments-1:0] seg_owned,
    input logic [NumSiso-1:0] fence_mask,
    input logic [NumSiso-1:0] engine_idle,
    input logic [NumSiso-1:0] engine_busy,
    input logic [NumSiso-1:0][CtxW-1:0] engine_ctx,
    input logic [NumSiso-1:0] regs_dec_fence_mask,
    input logic [NumSiso-1:0] dec_regs_fence_ack,

    input logic [Segments-1:0] valid_s1,
    input issue_t [Segments-1:0] issue_s1,
    input logic [NumSiso-1:0][LaneCountW-1:0] lane_s1,
    input logic [NumSiso-1:0] active_s1,
    input logic [1:0][NumSiso-1:0][BankBits-1:0] sys_sel_s1,
    input logic [NumSiso-1:0][BankBits-1:0] par_sel_s1,
    input logic [Segments-1:0] valid_s2,
    input logic [1:0][NumSiso-1:0] sys_en_s2,
    input logic [NumSiso-1:0] par_en_s2,

    input logic [NumSiso-1:0] out_valid,
    input logic [1:0][NumSiso-1:0][BankBits-1:0] wr_sel_w2,

    input logic   [Segments-1:0] valid_s4,
    input issue_t [Segments-1:0] issue_s4,
    input logic   [Segments-1:0] swap_s4,
    input logic   [Segments-1:0] swap_w2
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SegmentSize = NumSiso / Segments;
  localparam int unsigned CycleW = 32;

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  function automatic int unsigned owner_of(int unsigned index);
    return int'(seg_ctx[index/SegmentSize]);
  endfunction

  function automatic logic owned_by(int unsigned index, int unsigned ctx);
    return seg_owned[index/SegmentSize] && (owner_of(index) == ctx);
  endfunction

  // Reads of every running block in stage 1: each engine reads banks of its own block's
  // segments, and no two engines of any blocks meet on a bank of a half or a store
  logic [NumSiso-1:0] reading;
  logic bank_clash;
  logic foreign_bank;

  always_comb begin
    bank_clash   = 1'b0;
    foreign_bank = 1'b0;
    for (int a = 0; a < NumSiso; a++) begin
      reading[a] = active_s1[a] && valid_s1[owner_of(a)];
    end
    for (int a = 0; a < NumSiso; a++) begin
      if (reading[a]) begin
        if (!owned_by(
                int'(sys_sel_s1[0][a]), owner_of(a)
            ) || !owned_by(
                int'(sys_sel_s1[1][a]), owner_of(a)
            ) || !owned_by(
                int'(par_sel_s1[a]), owner_of(a)
            )) begin
          foreign_bank = 1'b1;
        end
      end
      for (int b = a + 1; b < NumSiso; b++) begin
        if (reading[a] && reading[b] &&
            (sys_sel_s1[0][a] == sys_sel_s1[0][b] || sys_sel_s1[1][a] == sys_sel_s1[1][b] ||
             par_sel_s1[a] == par_sel_s1[b])) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on) !bank_clash)
  else $error("two lanes read one bank");

  assert property (@(posedge clk) disable iff (!checks_on) !foreign_bank)
  else $error("an engine reads a bank outside its block's group");

  // A bank read in stage 2 belongs to a running block that owns the bank's segment
  logic stray_read;

  always_comb begin
    stray_read = 1'b0;
    for (int bank = 0; bank < NumSiso; bank++) begin
      if ((sys_en_s2[0][bank] || sys_en_s2[1][bank] || par_en_s2[bank]) &&
          !(seg_owned[bank/SegmentSize] && valid_s2[owner_of(
              bank
          )])) begin
        stray_read = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on) !stray_read)
  else $error("bank read without a running owner");

  // Writes of every block meet on no bank, and land in the group of the writing engine
  logic write_clash;
  logic foreign_write;

  always_comb begin
    write_clash   = 1'b0;
    foreign_write = 1'b0;
    for (int a = 0; a < NumSiso; a++) begin
      if (out_valid[a] && (!owned_by(
              int'(wr_sel_w2[0][a]), owner_of(a)
          ) || !owned_by(
              int'(wr_sel_w2[1][a]), owner_of(a)
          ))) begin
        foreign_write = 1'b1;
      end
      for (int b = a + 1; b < NumSiso; b++) begin
        if (out_valid[a] && out_valid[b] &&
            (wr_sel_w2[0][a] == wr_sel_w2[0][b] || wr_sel_w2[1][a] == wr_sel_w2[1][b])) begin
          write_clash = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on) !write_clash)
  else $error("two lanes write one bank");

  assert property (@(posedge clk) disable iff (!checks_on) !foreign_write)
  else $error("an engine writes a bank outside its block's group");

  // Engines: one block each, fenced only while idle, no work after the acknowledge. An
  // acknowledged engine stays out of work until its fence bit is cleared, whatever later
  // fence writes do to the mask of the block beside it.
  logic [NumSiso-1:0] acked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) acked_q <= '0;
    else acked_q <= (acked_q | dec_regs_fence_ack) & regs_dec_fence_mask;
  end

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_engine
    localparam int unsigned Segment = engine / SegmentSize;

    assert property (@(posedge clk) disable iff (!checks_on)
        (engine_busy[engine] || out_valid[engine]) |->
        seg_owned[Segment] && (int'(engine_ctx[engine]) == int'(seg_ctx[Segment])))
    else $error("engine %0d works for a block that does not own its segment", engine);

    assert property (@(posedge clk) disable iff (!checks_on) $changed(
        engine_ctx[engine]
    ) |-> $past(
        engine_idle[engine]
    ))
    else $error("engine %0d changed blocks while busy", engine);

    assert property (@(posedge clk) disable iff (!checks_on) $changed(
        fence_mask[engine]
    ) |-> $past(
        engine_idle[engine]
    ))
    else $error("fence of engine %0d applied with windows in flight", engine);

    assert property (@(posedge clk) disable iff (!checks_on)
        !(engine_busy[engine] && dec_regs_fence_ack[engine]))
    else $error("fenced engine %0d given work after its acknowledge", engine);

    assert property (@(posedge clk) disable iff (!checks_on)
        !((engine_busy[engine] || out_valid[engine]) && acked_q[engine]))
    else $error("fenced engine %0d works after an earlier acknowledge", engine);
  end

  // Per block: lanes of a pass on distinct engines, all of the pass present, window spacing
  // at the engine inputs and the level-1 swap
  for (genvar ctx = 0; ctx < Segments; ctx++) begin : g_ctx
    logic lane_clash;
    logic [LaneCountW:0] unfenced;
    logic [LaneCountW:0] active_count;
    logic [LaneCountW:0] expected_count;
    logic writing;

    always_comb begin
      lane_clash = 1'b0;
      unfenced = '0;
      active_count = '0;
      writing = 1'b0;
      for (int a = 0; a < NumSiso; a++) begin
        if (owned_by(a, ctx)) begin
          if (!fence_mask[a]) unfenced = unfenced + 1'b1;
          if (active_s1[a]) active_count = active_count + 1'b1;
          if (out_valid[a]) writing = 1'b1;
          for (int b = a + 1; b < NumSiso; b++) begin
            if (owned_by(b, ctx) && active_s1[a] && active_s1[b] && lane_s1[a] == lane_s1[b]) begin
              lane_clash = 1'b1;
            end
          end
        end
      end
      expected_count = (({1'b0, issue_s1[ctx].pass_base} + unfenced) > {1'b0, ctx_cfg[ctx].p}) ?
          {1'b0, ctx_cfg[ctx].p} - {1'b0, issue_s1[ctx].pass_base} : unfenced;
    end

    assert property (@(posedge clk) disable iff (!checks_on) valid_s1[ctx] |-> !lane_clash)
    else $error("two engines run one lane of context %0d", ctx);

    assert property (@(posedge clk) disable iff (!checks_on)
        valid_s1[ctx] |-> (active_count == expected_count))
    else $error("pass of context %0d does not cover its lanes", ctx);

    logic [CycleW-1:0] cycle_q;
    logic [1:0][CycleW-1:0] end_q;
    logic [1:0][4:0] steps_q;
    logic [1:0] seen_q;
    logic [4:0] steps_s4;

    assign steps_s4 = issue_s4[ctx].lane_last ? ctx_cfg[ctx].last_window_r4 : 5'(WindowR4);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cycle_q <= '0;
        seen_q  <= '0;
      end else begin
        cycle_q <= cycle_q + 1'b1;
        if (valid_s4[ctx] && issue_s4[ctx].last) begin
          end_q   <= {end_q[0], cycle_q};
          steps_q <= {steps_q[0], steps_s4};
          seen_q  <= {seen_q[0], 1'b1};
        end
      end
    end

    assert property (@(posedge clk) disable iff (!checks_on)
        (valid_s4[ctx] && issue_s4[ctx].first && seen_q[0]) |->
        (cycle_q + CycleW'(steps_s4) >= end_q[0] + CycleW'(steps_q[0]) + 1'b1))
    else $error("window outputs of context %0d would overlap the previous window", ctx);

    assert property (@(posedge clk) disable iff (!checks_on)
        (valid_s4[ctx] && issue_s4[ctx].first && seen_q[1]) |->
        (cycle_q >= end_q[1] + CycleW'(steps_q[1]) + 1'b1))
    else $error("window of context %0d starts before the engine has room", ctx);

    assert property (@(posedge clk) disable iff (!checks_on)
        (valid_s4[ctx] && swap_s4[ctx]) |->
        (ctx_cfg[ctx].code == CODE_DB) && issue_s4[ctx].half)
    else $error("level-1 swap outside constituent 2 of a duo-binary block");

    assert property (@(posedge clk) disable iff (!checks_on)
        (writing && swap_w2[ctx]) |-> (ctx_cfg[ctx].code == CODE_DB))
    else $error("level-1 swap of a write outside a duo-binary block");

    duo_binary_read_swap :
    cover property (@(posedge clk) disable iff (!checks_on) valid_s4[ctx] && swap_s4[ctx]);
    duo_binary_write_swap :
    cover property (@(posedge clk) disable iff (!checks_on) writing && swap_w2[ctx]);
  end

  // Two blocks in flight at once, reading and writing in the same cycle
  logic [Segments-1:0] reads_live;

  for (genvar ctx = 0; ctx < Segments; ctx++) begin : g_live
    assign reads_live[ctx] = valid_s1[ctx];
  end

  packed_blocks_read :
  cover property (@(posedge clk) disable iff (!checks_on) !$onehot0(reads_live));

endmodule

bind mct_decoder mct_decoder_checker #(.NumSiso(NumSiso)) u_decoder_checker (.*);
