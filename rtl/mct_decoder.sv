// Decoder core: engine array, address units, memories, networks and iteration control
//
// Up to Q blocks decode at once, each on an aligned group of segments, and a
// block is named by the context of its first segment. Every segment has its
// own read, parity and write address unit, which serve lanes (s - j)·E on of
// the block on context j, and every pipeline stage carries a valid bit and
// step fields per context, so blocks start and drain on their own. All lanes
// of a block share a row per cycle, so bank B + k of a group of G serves
// sub-block (k - row) mod G, and the shared networks take each engine to the
// bank of its lane. In constituent 2 of a duo-binary block the couples that
// the level-1 swap names have A and B exchanged on their way into the engines
// and back, one select per context and cycle.
module mct_decoder
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax,
    parameter int unsigned AxiDataW = 256,
    localparam int unsigned Streams = 3,
    localparam int unsigned Halves = 2,
    localparam int unsigned PerfBlocksW = $clog2(SegmentsMax + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic ctx_dec_cfg_valid,
    input dec_cfg_t ctx_dec_cfg,
    input logic ctx_dec_pending,
    input logic [JobSlots-1:0] ctx_dec_abort,
    output logic dec_ctx_commit,
    output logic dec_ctx_result_valid,
    output dec_result_t dec_ctx_result,

    output logic [Streams-1:0][Halves-1:0][NumSiso-1:0] dec_cb_rd_en,
    output logic [Streams-1:0][Halves-1:0][NumSiso-1:0][CbAddrW:0] dec_cb_rd_addr,
    input logic [Streams-1:0][Halves-1:0][NumSiso-1:0][ChW-1:0] cb_dec_rd_data,
    output logic [JobSlotW-1:0] dec_cb_tail_rd_slot,
    input tail_llr_t cb_dec_tail_rd_data,
    output logic dec_cb_release_valid,
    output logic [CbAddrW-1:0] dec_cb_release_words,

    output logic dec_dma_out_req_valid,
    input logic dma_dec_out_req_ready,
    output logic [AddrW-1:0] dec_dma_out_req_addr,
    output logic [DmaBeatsW-1:0] dec_dma_out_req_beats,
    output logic dec_dma_out_valid,
    input logic dma_dec_out_ready,
    output logic [AxiDataW-1:0] dec_dma_out_data,
    output logic [AxiDataW/8-1:0] dec_dma_out_strb,
    output logic dec_dma_out_last,
    input logic dma_dec_out_rsp_valid,
    input logic [1:0] dma_dec_out_rsp_resp,

    input logic [NumSiso-1:0] regs_dec_fence_mask,
    output logic [NumSiso-1:0] dec_regs_fence_ack,
    output logic dec_regs_perf_busy,
    output logic dec_regs_perf_block,
    output logic dec_regs_perf_idle_ready,
    output logic dec_regs_perf_idle_not_ready,
    output logic dec_regs_perf_drain_wait,
    output logic [PerfBlocksW-1:0] dec_regs_perf_blocks,
    output logic [LaneCountW-1:0] dec_regs_perf_engines
);

  localparam int unsigned Segments = pack_segments(NumSiso);
  localparam int unsigned SegmentSize = NumSiso / Segments;
  localparam int unsigned SegmentBits = $clog2(SegmentSize);
  localparam int unsigned CtxW = (Segments > 1) ? $clog2(Segments) : 1;
  localparam int unsigned BankBits = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int unsigned BankRows = ChunkRows / NumSiso;
  localparam int unsigned IndexW = (BankRows > 1) ? $clog2(BankRows) : 1;
  localparam int unsigned HdWordW = $clog2(hd_words(NumSiso));
  localparam int unsigned ChunkRowBits = $clog2(ChunkRows);
  localparam int unsigned ShiftW = 3;
  localparam int unsigned ReadLat = 4;
  localparam int unsigned LoadDelay = ReadLat + SisoOutLat - 3;
  localparam int unsigned WindowDepth = 4;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [NumStates-1:0][MetricW-1:0] metrics_t;

  // Bank and row arithmetic is done by bit slicing. Below four engines the
  // extrinsic banks and the code block pool outgrow the package's address widths.
  if (NumSiso < 4 || NumSiso > 16 || (1 << BankBits) != NumSiso) begin : g_siso_check
    $error("mct_decoder needs 4, 8 or 16 engines, not %0d", NumSiso);
  end

  typedef struct packed {
    logic [ExtHalfW-1:0] ext;
    logic [ChW-1:0] sys;
  } sys_ext_t;

  typedef struct packed {
    logic [ExtHalfW-1:0] ext;
    logic hd;
  } ext_hd_t;

  typedef struct packed {
    qpp_state_t state;
    logic [LaneCountW-1:0] pass_base;
    logic [4:0] steps;
    logic half;
  } window_t;

  // Bank B + k of a group serves sub-block (k - row) mod G, at word floor(row/G)·P + sub-block.
  // B is a multiple of G, so the bank index itself gives k.
  function automatic bank_t bank_sub(bank_t bank, bank_t row, bank_t mask);
    return (bank - row) & mask;
  endfunction

  function automatic bank_t lane_bank(bank_t row, bank_t sub, bank_t base, bank_t mask);
    return base | ((row + sub) & mask);
  endfunction

  function automatic logic [CbAddrW:0] bank_word(
      logic [RowW-1:0] row, bank_t sub, logic [LaneCountW-1:0] lanes, logic [ShiftW-1:0] shift);
    return (CbAddrW + 1)'((row >> shift) * RowW'(lanes)) + (CbAddrW + 1)'(sub);
  endfunction

  // Level-1 swap of a couple: A and B, and the values of symbols 01 and 10
  function automatic logic [1:0][ExtHalfW-1:0] swap_symbols(logic [1:0][ExtHalfW-1:0] values);
    logic [DbAprValues-1:0][ExtW-1:0] symbols;
    symbols = values;
    return {symbols[2], symbols[0], symbols[1]};
  endfunction

  // Iteration control
  dec_cfg_t [Segments-1:0] ctx_cfg;
  logic [Segments-1:0] ctx_commit;
  logic [Segments-1:0][SegmentW-1:0] seg_ctx;
  logic [Segments-1:0] seg_owned;
  logic [NumSiso-1:0] fence_mask;
  logic [NumSiso-1:0][LaneCountW-1:0] engine_rank;
  ctx_t [NumSiso-1:0] engine_ctx;
  logic [NumSiso-1:0] engine_active;
  logic [NumSiso-1:0] engine_busy;
  logic [NumSiso-1:0] engine_idle;
  logic [Segments-1:0] tail_valid;
  logic [Segments-1:0] half;
  logic [Segments-1:0] issue_valid;
  issue_t [Segments-1:0] issue;
  logic [Segments-1:0] agu_init;
  logic [Segments-1:0] agu_forward;
  logic [Segments-1:0] pipe_idle;
  logic [1:0][NumSiso-1:0] hd_wr_en;
  logic [1:0][NumSiso-1:0] hd_wr_bit;
  logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word;
  logic [1:0][NumSiso-1:0][IndexW-1:0] hd_wr_index;

  mct_iter_ctrl #(
      .NumSiso (NumSiso),
      .AxiDataW(AxiDataW)
  ) u_iter_ctrl (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctx_dec_cfg_valid           (ctx_dec_cfg_valid),
      .ctx_dec_cfg                 (ctx_dec_cfg),
      .ctx_dec_pending             (ctx_dec_pending),
      .ctx_dec_abort               (ctx_dec_abort),
      .dec_ctx_commit              (dec_ctx_commit),
      .dec_ctx_result_valid        (dec_ctx_result_valid),
      .dec_ctx_result              (dec_ctx_result),
      .dec_cb_release_valid        (dec_cb_release_valid),
      .dec_cb_release_words        (dec_cb_release_words),
      .dec_dma_out_req_valid       (dec_dma_out_req_valid),
      .dma_dec_out_req_ready       (dma_dec_out_req_ready),
      .dec_dma_out_req_addr        (dec_dma_out_req_addr),
      .dec_dma_out_req_beats       (dec_dma_out_req_beats),
      .dec_dma_out_valid           (dec_dma_out_valid),
      .dma_dec_out_ready           (dma_dec_out_ready),
      .dec_dma_out_data            (dec_dma_out_data),
      .dec_dma_out_strb            (dec_dma_out_strb),
      .dec_dma_out_last            (dec_dma_out_last),
      .dma_dec_out_rsp_valid       (dma_dec_out_rsp_valid),
      .dma_dec_out_rsp_resp        (dma_dec_out_rsp_resp),
      .regs_dec_fence_mask         (regs_dec_fence_mask),
      .dec_regs_fence_ack          (dec_regs_fence_ack),
      .dec_regs_perf_busy          (dec_regs_perf_busy),
      .dec_regs_perf_block         (dec_regs_perf_block),
      .dec_regs_perf_idle_ready    (dec_regs_perf_idle_ready),
      .dec_regs_perf_idle_not_ready(dec_regs_perf_idle_not_ready),
      .dec_regs_perf_drain_wait    (dec_regs_perf_drain_wait),
      .dec_regs_perf_blocks        (dec_regs_perf_blocks),
      .dec_regs_perf_engines       (dec_regs_perf_engines),
      .ctx_cfg                     (ctx_cfg),
      .ctx_commit                  (ctx_commit),
      .seg_ctx                     (seg_ctx),
      .seg_owned                   (seg_owned),
      .fence_mask                  (fence_mask),
      .engine_idle                 (engine_idle),
      .engine_busy                 (engine_busy),
      .tail_valid                  (tail_valid),
      .half                        (half),
      .issue_valid                 (issue_valid),
      .issue                       (issue),
      .agu_init                    (agu_init),
      .agu_forward                 (agu_forward),
      .pipe_idle                   (pipe_idle),
      .hd_wr_en                    (hd_wr_en),
      .hd_wr_bit                   (hd_wr_bit),
      .hd_wr_word                  (hd_wr_word),
      .hd_wr_index                 (hd_wr_index)
  );

  // Owners of segments, banks and engines
  ctx_t [Segments-1:0] seg_owner;
  dec_cfg_t [Segments-1:0] seg_cfg;
  bank_t [Segments-1:0] seg_base;
  bank_t [Segments-1:0] seg_mask;
  logic [Segments-1:0][ShiftW-1:0] seg_shift;
  logic [Segments-1:0][SisoIdW-1:0] seg_lane_base;
  logic [Segments-1:0] db_mode;

  for (genvar s = 0; s < Segments; s++) begin : g_owner
    assign seg_owner[s] = ctx_t'(seg_ctx[s]);
    assign seg_cfg[s] = ctx_cfg[seg_owner[s]];
    assign seg_base[s] = bank_t'(seg_owner[s]) << SegmentBits;
    assign seg_mask[s] = bank_t'((SegmentSize << seg_cfg[s].group_log) - 1);
    assign seg_shift[s] = ShiftW'(SegmentBits) + ShiftW'(seg_cfg[s].group_log);
    assign seg_lane_base[s] = SisoIdW'(s * SegmentSize) - (SisoIdW'(seg_owner[s]) << SegmentBits);
  end

  // Tail betas of both constituents, per context
  metrics_t [Segments-1:0][1:0] tail_beta;
  logic [Segments-1:0][1:0] tail_ready;

  always_comb begin
    dec_cb_tail_rd_slot = ctx_cfg[0].slot;
    for (int j = 1; j < Segments; j++) begin
      if (tail_valid[j]) dec_cb_tail_rd_slot = ctx_cfg[j].slot;
    end
  end

  for (genvar j = 0; j < Segments; j++) begin : g_tail
    mct_tail_beta u_tail_beta1 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tail_valid[j]),
        .in_sys   (cb_dec_tail_rd_data.sys1),
        .in_par   (cb_dec_tail_rd_data.par1),
        .out_valid(tail_ready[j][0]),
        .out_beta (tail_beta[j][0])
    );

    mct_tail_beta u_tail_beta2 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tail_valid[j]),
        .in_sys   (cb_dec_tail_rd_data.sys2),
        .in_par   (cb_dec_tail_rd_data.par2),
        .out_valid(tail_ready[j][1]),
        .out_beta (tail_beta[j][1])
    );
  end

  // Address units, one of each kind per segment
  qpp_state_t [Segments-1:0] read_state;
  logic [Segments-1:0][1:0][RowW-1:0] read_row;
  logic [Segments-1:0][1:0][SegmentSize-1:0][SisoIdW-1:0] read_sub;
  logic [Segments-1:0][RowW-1:0] par_row;
  qpp_state_t [Segments-1:0] write_state;
  logic [Segments-1:0][1:0][RowW-1:0] write_row;
  logic [Segments-1:0][1:0][SegmentSize-1:0][SisoIdW-1:0] write_sub;
  logic [Segments-1:0][2:0] agu_couple_odd;

  // Write side controls per context, used by the write units below
  logic [Segments-1:0] write_load;
  logic [Segments-1:0] write_backward;
  logic [Segments-1:0] write_half_q;
  window_t [Segments-1:0] write_window;

  for (genvar s = 0; s < Segments; s++) begin : g_agu
    qpp_state_t par_state;
    logic [RowW-1:0] par_row_odd;
    logic [SegmentSize-1:0][SisoIdW-1:0] par_sub_even;
    logic [SegmentSize-1:0][SisoIdW-1:0] par_sub_odd;
    logic [2:0][3:0] enc_couple_odd;
    qpp_state_t load_state;
    ctx_t owner;

    assign owner = seg_owner[s];

    // The window state holds every lane of the group, and this unit loads its own slice
    always_comb begin
      load_state = write_window[owner].state;
      load_state.lane_q = '0;
      for (int lane = 0; lane < SegmentSize; lane++) begin
        load_state.lane_q[lane] = write_window[owner].state.lane_q[seg_lane_base[s]+SisoIdW'(lane)];
      end
    end

    mct_qpp_agu #(
        .Lanes(SegmentSize)
    ) u_agu_read (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_k         (seg_cfg[s].k),
        .cfg_p         (seg_cfg[s].p),
        .cfg_m         (seg_cfg[s].m),
        .cfg_seed      (seg_cfg[s].qpp),
        .cfg_interleave(half[owner]),
        .cfg_lane_base (seg_lane_base[s]),
        .cfg_code      (seg_cfg[s].code),
        .cfg_arp       (seg_cfg[s].arp),
        .cmd_init      (seg_owned[s] && agu_init[owner]),
        .cmd_load      (1'b0),
        .load_state    ('0),
        .cmd_forward   (seg_owned[s] && agu_forward[owner]),
        .cmd_backward  (1'b0),
        .state         (read_state[s]),
        .row_even      (read_row[s][0]),
        .row_odd       (read_row[s][1]),
        .sub_even      (read_sub[s][0]),
        .sub_odd       (read_sub[s][1]),
        .couple_odd    (agu_couple_odd[s][0]),
        .enc_couple_odd(enc_couple_odd[0])
    );

    mct_qpp_agu #(
        .Lanes(SegmentSize)
    ) u_agu_parity (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_k         (seg_cfg[s].k),
        .cfg_p         (seg_cfg[s].p),
        .cfg_m         (seg_cfg[s].m),
        .cfg_seed      (seg_cfg[s].qpp),
        .cfg_interleave(1'b0),
        .cfg_lane_base (seg_lane_base[s]),
        .cfg_code      (seg_cfg[s].code),
        .cfg_arp       (seg_cfg[s].arp),
        .cmd_init      (seg_owned[s] && agu_init[owner]),
        .cmd_load      (1'b0),
        .load_state    ('0),
        .cmd_forward   (seg_owned[s] && agu_forward[owner]),
        .cmd_backward  (1'b0),
        .state         (par_state),
        .row_even      (par_row[s]),
        .row_odd       (par_row_odd),
        .sub_even      (par_sub_even),
        .sub_odd       (par_sub_odd),
        .couple_odd    (agu_couple_odd[s][1]),
        .enc_couple_odd(enc_couple_odd[1])
    );

    mct_qpp_agu #(
        .Lanes(SegmentSize)
    ) u_agu_write (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_k         (seg_cfg[s].k),
        .cfg_p         (seg_cfg[s].p),
        .cfg_m         (seg_cfg[s].m),
        .cfg_seed      (seg_cfg[s].qpp),
        .cfg_interleave(write_half_q[owner]),
        .cfg_lane_base (seg_lane_base[s]),
        .cfg_code      (seg_cfg[s].code),
        .cfg_arp       (seg_cfg[s].arp),
        .cmd_init      (1'b0),
        .cmd_load      (seg_owned[s] && write_load[owner]),
        .load_state    (load_state),
        .cmd_forward   (1'b0),
        .cmd_backward  (seg_owned[s] && write_backward[owner]),
        .state         (write_state[s]),
        .row_even      (write_row[s][0]),
        .row_odd       (write_row[s][1]),
        .sub_even      (write_sub[s][0]),
        .sub_odd       (write_sub[s][1]),
        .couple_odd    (agu_couple_odd[s][2]),
        .enc_couple_odd(enc_couple_odd[2])
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // The parity unit only gives the natural row
    logic unused_agu;
    assign unused_agu = ^{par_state, par_row_odd, par_sub_even, par_sub_odd, enc_couple_odd};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Read pipeline, s1: address unit outputs
  logic [Segments-1:0] valid_s1;
  issue_t [Segments-1:0] issue_s1;
  logic [Segments-1:0] swap_s1;
  logic [Segments-1:0][1:0][RowW-1:0] row_s1;
  logic [1:0][NumSiso-1:0][SisoIdW-1:0] sub_s1;
  logic [Segments-1:0][RowW-1:0] par_row_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= '0;
    else valid_s1 <= issue_valid;
  end

  for (genvar j = 0; j < Segments; j++) begin : g_s1_ctx
    always_ff @(posedge clk) begin
      if (issue_valid[j]) begin
        issue_s1[j] <= issue[j];
        swap_s1[j]  <= db_mode[j] && issue[j].half && agu_couple_odd[j][0];
      end
    end
  end

  for (genvar s = 0; s < Segments; s++) begin : g_s1_seg
    always_ff @(posedge clk) begin
      if (seg_owned[s] && issue_valid[seg_owner[s]]) begin
        row_s1[s] <= read_row[s];
        par_row_s1[s] <= par_row[s];
        for (int h = 0; h < Halves; h++) begin
          for (int lane = 0; lane < SegmentSize; lane++) begin
            sub_s1[h][s*SegmentSize+lane] <= read_sub[s][h][lane];
          end
        end
      end
    end
  end

  // s2: bank addresses and network selects. Lane l of the block on context j is slot
  // j·E + l of the sub-block vectors.
  logic [NumSiso-1:0][LaneCountW-1:0] lane_s1;
  logic [NumSiso-1:0] active_s1;
  logic [1:0][NumSiso-1:0][BankBits-1:0] sys_sel_s1;
  logic [NumSiso-1:0][BankBits-1:0] par_sel_s1;
  logic [1:0][NumSiso-1:0] sys_en_s1;
  logic [1:0][NumSiso-1:0][CbAddrW:0] sys_word_s1;
  logic [NumSiso-1:0] par_en_s1;
  logic [NumSiso-1:0][CbAddrW:0] par_word_s1;

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_rd_engine
    localparam int unsigned Segment = engine / SegmentSize;

    ctx_t  owner;
    bank_t base;
    bank_t mask;
    bank_t slot;

    assign owner = seg_owner[Segment];
    assign base = seg_base[Segment];
    assign mask = seg_mask[Segment];
    assign lane_s1[engine] = issue_s1[owner].pass_base + engine_rank[engine];
    assign slot = base | bank_t'(lane_s1[engine]);
    assign active_s1[engine] = seg_owned[Segment] && !fence_mask[engine] &&
        (lane_s1[engine] < seg_cfg[Segment].p);
    assign par_sel_s1[engine] = lane_bank(
        bank_t'(par_row_s1[Segment]), bank_t'(lane_s1[engine]), base, mask
    );
    for (genvar h = 0; h < Halves; h++) begin : g_half
      assign sys_sel_s1[h][engine] = lane_bank(
          bank_t'(row_s1[Segment][h]), bank_t'(sub_s1[h][slot]), base, mask
      );
    end
  end

  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_rd_bank
    localparam int unsigned Segment = bank / SegmentSize;

    bank_t mask;
    logic [ShiftW-1:0] shift;
    logic [LaneCountW-1:0] lanes;
    logic live;
    bank_t par_sub;

    assign mask = seg_mask[Segment];
    assign shift = seg_shift[Segment];
    assign lanes = seg_cfg[Segment].p;
    assign live = seg_owned[Segment] && valid_s1[seg_owner[Segment]];
    assign par_sub = bank_sub(bank_t'(bank), bank_t'(par_row_s1[Segment]), mask);
    assign par_en_s1[bank] = live && (LaneCountW'(par_sub) < lanes);
    assign par_word_s1[bank] = bank_word(par_row_s1[Segment], par_sub, lanes, shift);
    for (genvar h = 0; h < Halves; h++) begin : g_half
      bank_t sub;

      assign sub = bank_sub(bank_t'(bank), bank_t'(row_s1[Segment][h]), mask);
      assign sys_en_s1[h][bank] = live && (LaneCountW'(sub) < lanes);
      assign sys_word_s1[h][bank] = bank_word(row_s1[Segment][h], sub, lanes, shift);
    end
  end

  logic [Segments-1:0] valid_s2;
  issue_t [Segments-1:0] issue_s2;
  logic [Segments-1:0] swap_s2;
  logic [NumSiso-1:0] active_s2;
  logic [1:0][NumSiso-1:0][BankBits-1:0] sys_sel_s2;
  logic [NumSiso-1:0][BankBits-1:0] par_sel_s2;
  logic [1:0][NumSiso-1:0] sys_en_s2;
  logic [1:0][NumSiso-1:0][CbAddrW:0] sys_word_s2;
  logic [NumSiso-1:0] par_en_s2;
  logic [NumSiso-1:0][CbAddrW:0] par_word_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= '0;
      sys_en_s2 <= '0;
      par_en_s2 <= '0;
    end else begin
      valid_s2  <= valid_s1;
      sys_en_s2 <= sys_en_s1;
      par_en_s2 <= par_en_s1;
    end
  end

  for (genvar j = 0; j < Segments; j++) begin : g_s2_ctx
    always_ff @(posedge clk) begin
      if (valid_s1[j]) begin
        issue_s2[j] <= issue_s1[j];
        swap_s2[j]  <= swap_s1[j];
      end
    end
  end

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_s2_engine
    localparam int unsigned Segment = engine / SegmentSize;

    always_ff @(posedge clk) begin
      if (valid_s1[seg_owner[Segment]]) begin
        active_s2[engine]   <= active_s1[engine];
        par_sel_s2[engine]  <= par_sel_s1[engine];
        par_word_s2[engine] <= par_word_s1[engine];
        for (int h = 0; h < Halves; h++) begin
          sys_sel_s2[h][engine]  <= sys_sel_s1[h][engine];
          sys_word_s2[h][engine] <= sys_word_s1[h][engine];
        end
      end
    end
  end

  // Code block buffer and extrinsic reads
  logic [1:0][NumSiso-1:0] ext_rd_en;
  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_rd_addr;
  logic [1:0][NumSiso-1:0][ExtHalfW-1:0] ext_rd_data;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        automatic int segment = bank / SegmentSize;
        automatic ctx_t owner = seg_owner[segment];
        automatic logic [CbAddrW:0] base = (CbAddrW + 1)'(seg_cfg[segment].cb_base);
        dec_cb_rd_en[0][h][bank] = sys_en_s2[h][bank];
        dec_cb_rd_addr[0][h][bank] = sys_word_s2[h][bank] + base;
        dec_cb_rd_en[1][h][bank] = par_en_s2[bank] && !issue_s2[owner].half;
        dec_cb_rd_en[2][h][bank] = par_en_s2[bank] && issue_s2[owner].half;
        dec_cb_rd_addr[1][h][bank] = par_word_s2[bank] + base;
        dec_cb_rd_addr[2][h][bank] = par_word_s2[bank] + base;
        ext_rd_en[h][bank] = sys_en_s2[h][bank] && !issue_s2[owner].no_apr;
        ext_rd_addr[h][bank] = ExtAddrW'(sys_word_s2[h][bank]);
      end
    end
  end

  // s3: bank data into the read networks
  logic [Segments-1:0] valid_s3;
  issue_t [Segments-1:0] issue_s3;
  logic [Segments-1:0] swap_s3;
  logic [NumSiso-1:0] active_s3;
  logic [1:0][NumSiso-1:0][BankBits-1:0] sys_sel_s3;
  logic [NumSiso-1:0][BankBits-1:0] par_sel_s3;
  logic [NumSiso-1:0] read_sel_valid;
  sys_ext_t [1:0][NumSiso-1:0] sys_ext_in;
  logic [1:0][NumSiso-1:0][ChW-1:0] par_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= '0;
    else valid_s3 <= valid_s2;
  end

  for (genvar j = 0; j < Segments; j++) begin : g_s3_ctx
    always_ff @(posedge clk) begin
      if (valid_s2[j]) begin
        issue_s3[j] <= issue_s2[j];
        swap_s3[j]  <= swap_s2[j];
      end
    end
  end

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_s3_engine
    localparam int unsigned Segment = engine / SegmentSize;

    always_ff @(posedge clk) begin
      if (valid_s2[seg_owner[Segment]]) begin
        active_s3[engine]  <= active_s2[engine];
        par_sel_s3[engine] <= par_sel_s2[engine];
        for (int h = 0; h < Halves; h++) sys_sel_s3[h][engine] <= sys_sel_s2[h][engine];
      end
    end

    assign read_sel_valid[engine] = valid_s3[seg_owner[Segment]] && active_s3[engine];
  end

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        automatic ctx_t owner = seg_owner[bank/SegmentSize];
        sys_ext_in[h][bank] = '{ext: ext_rd_data[h][bank], sys: cb_dec_rd_data[0][h][bank]};
        par_in[h][bank] = issue_s3[owner].half ? cb_dec_rd_data[2][h][bank] :
            cb_dec_rd_data[1][h][bank];
      end
    end
  end

  sys_ext_t [1:0][NumSiso-1:0] sys_ext_out;
  logic [1:0][NumSiso-1:0][ChW-1:0] par_out;
  logic [1:0][NumSiso-1:0] sys_ext_valid;
  logic [1:0][NumSiso-1:0] par_valid;

  for (genvar h = 0; h < Halves; h++) begin : g_read_net
    mct_perm_net #(
        .N      (NumSiso),
        .Width  ($bits(sys_ext_t)),
        .Scatter(1'b0)
    ) u_sys_ext_net (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid ('0),
        .in_data  (sys_ext_in[h]),
        .sel      (sys_sel_s3[h]),
        .sel_valid(read_sel_valid),
        .out_valid(sys_ext_valid[h]),
        .out_data (sys_ext_out[h])
    );

    mct_perm_net #(
        .N      (NumSiso),
        .Width  (ChW),
        .Scatter(1'b0)
    ) u_par_net (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid ('0),
        .in_data  (par_in[h]),
        .sel      (par_sel_s3),
        .sel_valid(read_sel_valid),
        .out_valid(par_valid[h]),
        .out_data (par_out[h])
    );
  end

  // s4: engine inputs
  logic [Segments-1:0] valid_s4;
  issue_t [Segments-1:0] issue_s4;
  logic [Segments-1:0] swap_s4;
  logic [NumSiso-1:0][1:0][ChW-1:0] engine_sys;
  logic [NumSiso-1:0][1:0][ExtHalfW-1:0] engine_apr;
  logic [NumSiso-1:0][1:0][ChW-1:0] engine_par;
  metrics_t [NumSiso-1:0] init_alpha;
  metrics_t [NumSiso-1:0] init_beta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= '0;
    else valid_s4 <= valid_s3;
  end

  for (genvar j = 0; j < Segments; j++) begin : g_s4_ctx
    always_ff @(posedge clk) begin
      if (valid_s3[j]) begin
        issue_s4[j] <= issue_s3[j];
        swap_s4[j]  <= swap_s3[j];
      end
    end
  end

  // The first half-iteration of a block has no a-priori input
  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      automatic ctx_t owner = seg_owner[engine/SegmentSize];
      automatic logic swap = swap_s4[owner];
      logic [1:0][ExtHalfW-1:0] apr;
      for (int h = 0; h < Halves; h++) begin
        engine_sys[engine][h] = sys_ext_out[swap?Halves-1-h : h][engine].sys;
        apr[h] = issue_s4[owner].no_apr ? '0 : sys_ext_out[h][engine].ext;
        engine_par[engine][h] = par_out[h][engine];
      end
      engine_apr[engine] = swap ? swap_symbols(apr) : apr;
    end
  end

  // Engines
  logic [Segments-1:0] ctx_algo;
  logic [Segments-1:0][ScaleW-1:0] ctx_scale;
  logic [Segments-1:0] ctx_code;
  logic [Segments-1:0][LaneCountW-1:0] ctx_p;
  logic [Segments-1:0][LaneCountW-1:0] pass_base_s4;
  logic [Segments-1:0] first_s4;
  logic [Segments-1:0] last_s4;
  logic [Segments-1:0] lane_first_s4;
  logic [Segments-1:0] lane_last_s4;
  logic [NumSiso-1:0] out_valid;
  logic [NumSiso-1:0] out_last;
  logic [NumSiso-1:0][1:0][ExtHalfW-1:0] out_ext;
  logic [NumSiso-1:0][1:0] out_hd;
  logic [NumSiso-1:0] out_beta_valid;
  metrics_t [NumSiso-1:0] out_beta;
  logic [NumSiso-1:0] out_alpha_valid;
  metrics_t [NumSiso-1:0] out_alpha;

  for (genvar j = 0; j < Segments; j++) begin : g_array_ctx
    assign db_mode[j] = (ctx_cfg[j].code == CODE_DB);
    assign ctx_algo[j] = ctx_cfg[j].algo;
    assign ctx_scale[j] = ctx_cfg[j].scale;
    assign ctx_code[j] = ctx_cfg[j].code;
    assign ctx_p[j] = ctx_cfg[j].p;
    assign pass_base_s4[j] = issue_s4[j].pass_base;
    assign first_s4[j] = issue_s4[j].first;
    assign last_s4[j] = issue_s4[j].last;
    assign lane_first_s4[j] = issue_s4[j].lane_first;
    assign lane_last_s4[j] = issue_s4[j].lane_last;
  end

  mct_siso_array #(
      .NumSiso(NumSiso)
  ) u_array (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_commit     (ctx_commit),
      .ctx_algo       (ctx_algo),
      .ctx_scale      (ctx_scale),
      .ctx_code       (ctx_code),
      .ctx_p          (ctx_p),
      .seg_ctx        (seg_owner),
      .seg_owned      (seg_owned),
      .fence_mask     (fence_mask),
      .pass_base      (pass_base_s4),
      .in_valid       (valid_s4),
      .in_first       (first_s4),
      .in_last        (last_s4),
      .in_lane_first  (lane_first_s4),
      .in_lane_last   (lane_last_s4),
      .in_sys         (engine_sys),
      .in_apr         (engine_apr),
      .in_par         (engine_par),
      .in_alpha_init  (init_alpha),
      .in_beta_init   (init_beta),
      .out_valid      (out_valid),
      .out_last       (out_last),
      .out_ext        (out_ext),
      .out_hd         (out_hd),
      .out_beta_valid (out_beta_valid),
      .out_beta       (out_beta),
      .out_alpha_valid(out_alpha_valid),
      .out_alpha      (out_alpha),
      .engine_ctx     (engine_ctx),
      .engine_rank    (engine_rank),
      .engine_active  (engine_active),
      .engine_busy    (engine_busy),
      .idle           (engine_idle)
  );

  // Boundary values
  logic [Segments-1:0] bnd_rd_valid;
  logic [Segments-1:0] bnd_idle;

  for (genvar j = 0; j < Segments; j++) begin : g_bnd_ctx
    assign bnd_rd_valid[j] = valid_s1[j] && issue_s1[j].first;
  end

  mct_bnd_store #(
      .NumSiso(NumSiso)
  ) u_bnd_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_cfg        (ctx_cfg),
      .seg_ctx        (seg_ctx),
      .seg_owned      (seg_owned),
      .fence_mask     (fence_mask),
      .engine_rank    (engine_rank),
      .rd_valid       (bnd_rd_valid),
      .rd_issue       (issue_s1),
      .tail_beta      (tail_beta),
      .init_alpha     (init_alpha),
      .init_beta      (init_beta),
      .out_beta_valid (out_beta_valid),
      .out_beta       (out_beta),
      .out_alpha_valid(out_alpha_valid),
      .out_alpha      (out_alpha),
      .idle           (bnd_idle)
  );

  // Write side: each window's outputs are addressed by replaying it backwards
  logic [Segments-1:0] window_empty;
  logic [Segments-1:0] window_full;
  logic [Segments-1:0][$clog2(WindowDepth+1)-1:0] window_count;
  logic [Segments-1:0][LoadDelay-1:0] load_delay_q;
  logic [Segments-1:0][4:0] replay_q;
  logic [Segments-1:0][LaneCountW-1:0] write_pass_base_q;

  for (genvar j = 0; j < Segments; j++) begin : g_window
    window_t window_push;

    // Group lane l sits in lane l mod E of segment j + l/E
    always_comb begin
      window_push = '{
          state: read_state[j],
          pass_base: issue[j].pass_base,
          steps: issue[j].lane_last ? ctx_cfg[j].last_window_r4 : 5'(WindowR4),
          half: issue[j].half
      };
      window_push.state.lane_q = '0;
      for (int s = j; s < Segments; s++) begin
        for (int lane = 0; lane < SegmentSize; lane++) begin
          window_push.state.lane_q[(s-j)*SegmentSize+lane] = read_state[s].lane_q[lane];
        end
      end
    end

    assign write_load[j] = load_delay_q[j][LoadDelay-1];
    assign write_backward[j] = (replay_q[j] > 5'd1);

    mct_fifo #(
        .Width($bits(window_t)),
        .Depth(WindowDepth)
    ) u_window_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (issue_valid[j] && issue[j].last),
        .push_data(window_push),
        .pop      (write_load[j]),
        .head_data(write_window[j]),
        .empty    (window_empty[j]),
        .full     (window_full[j]),
        .count    (window_count[j])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_delay_q[j] <= '0;
        replay_q[j] <= '0;
      end else begin
        load_delay_q[j] <= {load_delay_q[j][LoadDelay-2:0], issue_valid[j] && issue[j].last};
        if (write_load[j]) replay_q[j] <= write_window[j].steps;
        else if (replay_q[j] != '0) replay_q[j] <= replay_q[j] - 1'b1;
      end
    end

    // The write units take the half of the next window once the current replay ends, which
    // is well before that window loads whenever the half changes
    always_ff @(posedge clk) begin
      if (write_load[j]) write_pass_base_q[j] <= write_window[j].pass_base;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) write_half_q[j] <= 1'b0;
      else if (replay_q[j] == '0 && !window_empty[j]) write_half_q[j] <= write_window[j].half;
    end
  end

  // w1: replayed addresses, one cycle ahead of the selects
  logic [Segments-1:0] replaying;
  logic [Segments-1:0] valid_w1;
  logic [Segments-1:0] half_w1;
  logic [Segments-1:0] swap_w1;
  logic [Segments-1:0][LaneCountW-1:0] pass_base_w1;
  logic [Segments-1:0][1:0][RowW-1:0] row_w1;
  logic [1:0][NumSiso-1:0][SisoIdW-1:0] sub_w1;

  for (genvar j = 0; j < Segments; j++) begin : g_w1_ctx
    assign replaying[j] = (replay_q[j] != '0);

    always_ff @(posedge clk) begin
      if (replaying[j]) begin
        half_w1[j] <= write_half_q[j];
        swap_w1[j] <= db_mode[j] && write_half_q[j] && agu_couple_odd[j][2];
        pass_base_w1[j] <= write_pass_base_q[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_w1 <= '0;
    else valid_w1 <= replaying;
  end

  for (genvar s = 0; s < Segments; s++) begin : g_w1_seg
    always_ff @(posedge clk) begin
      if (seg_owned[s] && replaying[seg_owner[s]]) begin
        row_w1[s] <= write_row[s];
        for (int h = 0; h < Halves; h++) begin
          for (int lane = 0; lane < SegmentSize; lane++) begin
            sub_w1[h][s*SegmentSize+lane] <= write_sub[s][h][lane];
          end
        end
      end
    end
  end

  // w2: selects and bank addresses, aligned with the engine outputs. A chunk of a block holds
  // 16·G/S rows of a sub-block, and row r'' of it goes to entry floor(r''/G) of its bank.
  logic [1:0][NumSiso-1:0][BankBits-1:0] wr_sel_w1;
  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_addr_w1;
  logic [1:0][NumSiso-1:0][ HdWordW-1:0] hd_word_w1;
  logic [1:0][NumSiso-1:0][  IndexW-1:0] hd_index_w1;

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_wr_engine
    localparam int unsigned Segment = engine / SegmentSize;

    bank_t base;
    bank_t mask;
    bank_t slot;

    assign base = seg_base[Segment];
    assign mask = seg_mask[Segment];
    assign slot = base | bank_t'(pass_base_w1[seg_owner[Segment]] + engine_rank[engine]);
    for (genvar h = 0; h < Halves; h++) begin : g_half
      assign wr_sel_w1[h][engine] = lane_bank(
          bank_t'(row_w1[Segment][h]), bank_t'(sub_w1[h][slot]), base, mask
      );
    end
  end

  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_wr_bank
    localparam int unsigned Segment = bank / SegmentSize;

    bank_t mask;
    logic [ShiftW-1:0] shift;
    logic [LaneCountW-1:0] lanes;
    logic [ShiftW-1:0] chunk_shift;

    assign mask = seg_mask[Segment];
    assign shift = seg_shift[Segment];
    assign lanes = seg_cfg[Segment].p;
    assign chunk_shift = shift + ShiftW'(ChunkRowBits - BankBits);
    for (genvar h = 0; h < Halves; h++) begin : g_half
      logic [RowW-1:0] row;
      bank_t sub;

      assign row = row_w1[Segment][h];
      assign sub = bank_sub(bank_t'(bank), bank_t'(row), mask);
      assign ext_addr_w1[h][bank] = ExtAddrW'(bank_word(row, sub, lanes, shift));
      assign hd_word_w1[h][bank] = HdWordW'(bank_word(row, sub, lanes, chunk_shift));
      assign hd_index_w1[h][bank] = IndexW'((row >> shift) & RowW'(BankRows - 1));
    end
  end

  logic [Segments-1:0] valid_w2;
  logic [Segments-1:0] half_w2;
  logic [Segments-1:0] swap_w2;
  logic [1:0][NumSiso-1:0][BankBits-1:0] wr_sel_w2;
  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_addr_w2;
  logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_word_w2;
  logic [1:0][NumSiso-1:0][IndexW-1:0] hd_index_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_w2 <= '0;
    else valid_w2 <= valid_w1;
  end

  for (genvar j = 0; j < Segments; j++) begin : g_w2_ctx
    always_ff @(posedge clk) begin
      if (valid_w1[j]) begin
        half_w2[j] <= half_w1[j];
        swap_w2[j] <= swap_w1[j];
      end
    end
  end

  for (genvar index = 0; index < NumSiso; index++) begin : g_w2_port
    localparam int unsigned Segment = index / SegmentSize;

    always_ff @(posedge clk) begin
      if (valid_w1[seg_owner[Segment]]) begin
        for (int h = 0; h < Halves; h++) begin
          wr_sel_w2[h][index]   <= wr_sel_w1[h][index];
          ext_addr_w2[h][index] <= ext_addr_w1[h][index];
          hd_word_w2[h][index]  <= hd_word_w1[h][index];
          hd_index_w2[h][index] <= hd_index_w1[h][index];
        end
      end
    end
  end

  // w3: write networks to the banks
  ext_hd_t [1:0][NumSiso-1:0] wr_in;
  logic [1:0][NumSiso-1:0] wr_out_valid;
  ext_hd_t [1:0][NumSiso-1:0] wr_out;

  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      automatic logic swap = swap_w2[seg_owner[engine/SegmentSize]];
      logic [1:0][ExtHalfW-1:0] ext;
      ext = swap ? swap_symbols(out_ext[engine]) : out_ext[engine];
      for (int h = 0; h < Halves; h++) begin
        wr_in[h][engine] = '{ext: ext[h], hd: out_hd[engine][swap?Halves-1-h : h]};
      end
    end
  end

  for (genvar h = 0; h < Halves; h++) begin : g_write_net
    mct_perm_net #(
        .N      (NumSiso),
        .Width  ($bits(ext_hd_t)),
        .Scatter(1'b1)
    ) u_write_net (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_valid),
        .in_data  (wr_in[h]),
        .sel      (wr_sel_w2[h]),
        .sel_valid('0),
        .out_valid(wr_out_valid[h]),
        .out_data (wr_out[h])
    );
  end

  logic [Segments-1:0] valid_w3;
  logic [Segments-1:0] half_w3;
  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_addr_w3;
  logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_word_w3;
  logic [1:0][NumSiso-1:0][IndexW-1:0] hd_index_w3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_w3 <= '0;
    else valid_w3 <= valid_w2;
  end

  for (genvar j = 0; j < Segments; j++) begin : g_w3_ctx
    always_ff @(posedge clk) begin
      if (valid_w2[j]) half_w3[j] <= half_w2[j];
    end
  end

  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_w3_bank
    localparam int unsigned Segment = bank / SegmentSize;

    always_ff @(posedge clk) begin
      if (valid_w2[seg_owner[Segment]]) begin
        for (int h = 0; h < Halves; h++) begin
          ext_addr_w3[h][bank] <= ext_addr_w2[h][bank];
          hd_word_w3[h][bank]  <= hd_word_w2[h][bank];
          hd_index_w3[h][bank] <= hd_index_w2[h][bank];
        end
      end
    end
  end

  // Extrinsic memory and hard decisions
  logic [1:0][NumSiso-1:0][ExtHalfW-1:0] ext_wr_data;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        ext_wr_data[h][bank] = wr_out[h][bank].ext;
        hd_wr_bit[h][bank] = wr_out[h][bank].hd;
        hd_wr_en[h][bank] = wr_out_valid[h][bank] && half_w3[seg_owner[bank/SegmentSize]];
      end
    end
  end

  assign hd_wr_word  = hd_word_w3;
  assign hd_wr_index = hd_index_w3;

  mct_ext_mem #(
      .NumSiso  (NumSiso),
      .BankWords(ext_bank_words(NumSiso))
  ) u_ext_mem (
      .clk    (clk),
      .rd_en  (ext_rd_en),
      .rd_addr(ext_rd_addr),
      .rd_data(ext_rd_data),
      .wr_en  (wr_out_valid),
      .wr_addr(ext_addr_w3),
      .wr_data(ext_wr_data)
  );

  // Nothing of a context in flight between the sequencer and the memories
  for (genvar j = 0; j < Segments; j++) begin : g_idle
    logic [NumSiso-1:0] mine;

    for (genvar engine = 0; engine < NumSiso; engine++) begin : g_engine
      assign mine[engine] = seg_owned[engine/SegmentSize] &&
          (seg_owner[engine/SegmentSize] == ctx_t'(j));
    end

    assign pipe_idle[j] = !valid_s1[j] && !valid_s2[j] && !valid_s3[j] && !valid_s4[j] &&
        window_empty[j] && (load_delay_q[j] == '0) && !replaying[j] && !valid_w1[j] &&
        !valid_w2[j] && !valid_w3[j] && bnd_idle[j] && (&(engine_idle | ~mine)) &&
        !(|(out_valid & mine));
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Unused outputs of shared units, and status that only the checker watches
  logic unused_outputs;
  assign unused_outputs = ^{engine_active, engine_ctx, out_last, tail_ready, write_state,
                            sys_ext_valid, par_valid, window_full, window_count, issue_s4,
                            ctx_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
