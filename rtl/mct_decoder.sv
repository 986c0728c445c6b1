// Decoder core: engine array, address units, memories, networks and iteration control
//
// One QPP unit walks the systematic and extrinsic reads of the active half
// (interleaved in constituent 2), one walks the parity reads in natural order,
// and one replays each window backwards to address the engine outputs. All
// lanes share a row per cycle, so bank j of a half serves sub-block
// (j - row) mod S, and the networks take each engine to the bank of its lane.
// A duo-binary couple fills one row of both halves. In constituent 2 the
// couples that the level-1 swap names have A and B exchanged on their way into
// the engines and back, which is one select for all lanes of a cycle.
module mct_decoder
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso  = SisoMax,
    parameter  int unsigned AxiDataW = 256,
    localparam int unsigned Streams  = 3,
    localparam int unsigned Halves   = 2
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
    output logic dec_regs_perf_idle_not_ready
);

  localparam int unsigned BankBits = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int unsigned Groups = ChunkRows / NumSiso;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned HdWordW = $clog2(hd_words(NumSiso));
  localparam int unsigned ChunkRowBits = $clog2(ChunkRows);
  localparam int unsigned ReadLat = 4;
  localparam int unsigned LoadDelay = ReadLat + SisoOutLat - 3;
  localparam int unsigned WindowDepth = 4;

  typedef logic [BankBits-1:0] bank_t;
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

  // Bank j of a half serves sub-block (j - row) mod S, at word floor(row/S)·P + sub-block
  function automatic bank_t bank_sub(bank_t bank, bank_t row);
    return bank - row;
  endfunction

  function automatic logic [CbAddrW:0] bank_word(logic [RowW-1:0] row, bank_t sub,
                                                 logic [LaneCountW-1:0] lanes);
    return (CbAddrW + 1)'((row >> BankBits) * RowW'(lanes)) + (CbAddrW + 1)'(sub);
  endfunction

  // Level-1 swap of a couple: A and B, and the values of symbols 01 and 10
  function automatic logic [1:0][ExtHalfW-1:0] swap_symbols(logic [1:0][ExtHalfW-1:0] values);
    logic [DbAprValues-1:0][ExtW-1:0] symbols;
    symbols = values;
    return {symbols[2], symbols[0], symbols[1]};
  endfunction

  // Iteration control
  dec_cfg_t cfg;
  logic [NumSiso-1:0] fence_mask;
  logic [LaneCountW-1:0] unfenced_count;
  logic [NumSiso-1:0][LaneCountW-1:0] engine_rank;
  logic [NumSiso-1:0] engine_active;
  logic [NumSiso-1:0] engine_idle;
  logic tail_valid;
  logic half;
  logic issue_valid;
  issue_t issue;
  logic agu_init;
  logic agu_forward;
  logic pipe_idle;
  logic [1:0][NumSiso-1:0] hd_wr_en;
  logic [1:0][NumSiso-1:0] hd_wr_bit;
  logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word;
  logic [1:0][GroupW-1:0] hd_wr_group;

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
      .cfg                         (cfg),
      .fence_mask                  (fence_mask),
      .unfenced_count              (unfenced_count),
      .engine_idle                 (engine_idle),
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
      .hd_wr_group                 (hd_wr_group)
  );

  // Tail betas of both constituents
  metrics_t [1:0] tail_beta;
  logic [1:0] tail_ready;

  assign dec_cb_tail_rd_slot = cfg.slot;

  mct_tail_beta u_tail_beta1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tail_valid),
      .in_sys   (cb_dec_tail_rd_data.sys1),
      .in_par   (cb_dec_tail_rd_data.par1),
      .out_valid(tail_ready[0]),
      .out_beta (tail_beta[0])
  );

  mct_tail_beta u_tail_beta2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tail_valid),
      .in_sys   (cb_dec_tail_rd_data.sys2),
      .in_par   (cb_dec_tail_rd_data.par2),
      .out_valid(tail_ready[1]),
      .out_beta (tail_beta[1])
  );

  // Address units
  qpp_state_t read_state;
  logic [RowW-1:0] read_row_even;
  logic [RowW-1:0] read_row_odd;
  logic [NumSiso-1:0][SisoIdW-1:0] read_sub_even;
  logic [NumSiso-1:0][SisoIdW-1:0] read_sub_odd;
  logic [RowW-1:0] par_row;
  qpp_state_t par_state;
  logic [RowW-1:0] par_row_odd;
  logic [NumSiso-1:0][SisoIdW-1:0] par_sub_even;
  logic [NumSiso-1:0][SisoIdW-1:0] par_sub_odd;
  qpp_state_t write_state;
  logic write_load;
  logic write_backward;
  logic write_half_q;
  window_t write_window;
  logic [RowW-1:0] write_row_even;
  logic [RowW-1:0] write_row_odd;
  logic [NumSiso-1:0][SisoIdW-1:0] write_sub_even;
  logic [NumSiso-1:0][SisoIdW-1:0] write_sub_odd;

  // Only the read and write units need the couple parity, for the swap
  logic [2:0] agu_couple_odd;
  logic [2:0][3:0] agu_enc_couple_odd;
  logic db_mode;

  assign db_mode = (cfg.code == CODE_DB);

  mct_qpp_agu #(
      .Lanes(NumSiso)
  ) u_agu_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_k         (cfg.k),
      .cfg_p         (cfg.p),
      .cfg_m         (cfg.m),
      .cfg_seed      (cfg.qpp),
      .cfg_interleave(half),
      .cfg_code      (cfg.code),
      .cfg_arp       (cfg.arp),
      .cmd_init      (agu_init),
      .cmd_load      (1'b0),
      .load_state    ('0),
      .cmd_forward   (agu_forward),
      .cmd_backward  (1'b0),
      .state         (read_state),
      .row_even      (read_row_even),
      .row_odd       (read_row_odd),
      .sub_even      (read_sub_even),
      .sub_odd       (read_sub_odd),
      .couple_odd    (agu_couple_odd[0]),
      .enc_couple_odd(agu_enc_couple_odd[0])
  );

  mct_qpp_agu #(
      .Lanes(NumSiso)
  ) u_agu_parity (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_k         (cfg.k),
      .cfg_p         (cfg.p),
      .cfg_m         (cfg.m),
      .cfg_seed      (cfg.qpp),
      .cfg_interleave(1'b0),
      .cfg_code      (cfg.code),
      .cfg_arp       (cfg.arp),
      .cmd_init      (agu_init),
      .cmd_load      (1'b0),
      .load_state    ('0),
      .cmd_forward   (agu_forward),
      .cmd_backward  (1'b0),
      .state         (par_state),
      .row_even      (par_row),
      .row_odd       (par_row_odd),
      .sub_even      (par_sub_even),
      .sub_odd       (par_sub_odd),
      .couple_odd    (agu_couple_odd[1]),
      .enc_couple_odd(agu_enc_couple_odd[1])
  );

  mct_qpp_agu #(
      .Lanes(NumSiso)
  ) u_agu_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_k         (cfg.k),
      .cfg_p         (cfg.p),
      .cfg_m         (cfg.m),
      .cfg_seed      (cfg.qpp),
      .cfg_interleave(write_half_q),
      .cfg_code      (cfg.code),
      .cfg_arp       (cfg.arp),
      .cmd_init      (1'b0),
      .cmd_load      (write_load),
      .load_state    (write_window.state),
      .cmd_forward   (1'b0),
      .cmd_backward  (write_backward),
      .state         (write_state),
      .row_even      (write_row_even),
      .row_odd       (write_row_odd),
      .sub_even      (write_sub_even),
      .sub_odd       (write_sub_odd),
      .couple_odd    (agu_couple_odd[2]),
      .enc_couple_odd(agu_enc_couple_odd[2])
  );

  // Read pipeline, s1: address unit outputs
  logic valid_s1;
  issue_t issue_s1;
  logic [1:0][RowW-1:0] row_s1;
  logic [1:0][NumSiso-1:0][SisoIdW-1:0] sub_s1;
  logic [RowW-1:0] par_row_s1;
  logic swap_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= issue_valid;
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      issue_s1 <= issue;
      row_s1 <= {read_row_odd, read_row_even};
      sub_s1 <= {read_sub_odd, read_sub_even};
      par_row_s1 <= par_row;
      swap_s1 <= db_mode && issue.half && agu_couple_odd[0];
    end
  end

  // s2: bank addresses and network selects
  logic [NumSiso-1:0][LaneCountW-1:0] lane_s1;
  logic [NumSiso-1:0] active_s1;
  logic [1:0][NumSiso-1:0][BankBits-1:0] sys_sel_s1;
  logic [NumSiso-1:0][BankBits-1:0] par_sel_s1;
  logic [1:0][NumSiso-1:0] sys_en_s1;
  logic [1:0][NumSiso-1:0][CbAddrW:0] sys_word_s1;
  logic [NumSiso-1:0] par_en_s1;
  logic [NumSiso-1:0][CbAddrW:0] par_word_s1;

  for (genvar engine = 0; engine < NumSiso; engine++) begin : g_rd_engine
    logic [SisoIdW-1:0] lane_index;

    assign lane_s1[engine] = issue_s1.pass_base + engine_rank[engine];
    assign lane_index = SisoIdW'(lane_s1[engine]);
    assign active_s1[engine] = !fence_mask[engine] && (lane_s1[engine] < cfg.p);
    assign par_sel_s1[engine] = bank_t'(par_row_s1) + bank_t'(lane_s1[engine]);
    for (genvar h = 0; h < Halves; h++) begin : g_half
      assign sys_sel_s1[h][engine] = bank_t'(row_s1[h]) + bank_t'(sub_s1[h][lane_index]);
    end
  end

  for (genvar bank = 0; bank < NumSiso; bank++) begin : g_rd_bank
    bank_t par_sub;

    assign par_sub = bank_sub(bank_t'(bank), bank_t'(par_row_s1));
    assign par_en_s1[bank] = valid_s1 && (LaneCountW'(par_sub) < cfg.p);
    assign par_word_s1[bank] = bank_word(par_row_s1, par_sub, cfg.p);
    for (genvar h = 0; h < Halves; h++) begin : g_half
      bank_t sub;

      assign sub = bank_sub(bank_t'(bank), bank_t'(row_s1[h]));
      assign sys_en_s1[h][bank] = valid_s1 && (LaneCountW'(sub) < cfg.p);
      assign sys_word_s1[h][bank] = bank_word(row_s1[h], sub, cfg.p);
    end
  end

  logic valid_s2;
  issue_t issue_s2;
  logic swap_s2;
  logic [NumSiso-1:0] active_s2;
  logic [1:0][NumSiso-1:0][BankBits-1:0] sys_sel_s2;
  logic [NumSiso-1:0][BankBits-1:0] par_sel_s2;
  logic [1:0][NumSiso-1:0] sys_en_s2;
  logic [1:0][NumSiso-1:0][CbAddrW:0] sys_word_s2;
  logic [NumSiso-1:0] par_en_s2;
  logic [NumSiso-1:0][CbAddrW:0] par_word_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      sys_en_s2 <= '0;
      par_en_s2 <= '0;
    end else begin
      valid_s2  <= valid_s1;
      sys_en_s2 <= sys_en_s1;
      par_en_s2 <= par_en_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      issue_s2 <= issue_s1;
      swap_s2 <= swap_s1;
      active_s2 <= active_s1;
      sys_sel_s2 <= sys_sel_s1;
      par_sel_s2 <= par_sel_s1;
      sys_word_s2 <= sys_word_s1;
      par_word_s2 <= par_word_s1;
    end
  end

  // Code block buffer and extrinsic reads
  logic [1:0][NumSiso-1:0] ext_rd_en;
  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_rd_addr;
  logic [1:0][NumSiso-1:0][ExtHalfW-1:0] ext_rd_data;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        dec_cb_rd_en[0][h][bank] = sys_en_s2[h][bank];
        dec_cb_rd_addr[0][h][bank] = sys_word_s2[h][bank] + (CbAddrW + 1)'(cfg.cb_base);
        dec_cb_rd_en[1][h][bank] = par_en_s2[bank] && !issue_s2.half;
        dec_cb_rd_en[2][h][bank] = par_en_s2[bank] && issue_s2.half;
        dec_cb_rd_addr[1][h][bank] = par_word_s2[bank] + (CbAddrW + 1)'(cfg.cb_base);
        dec_cb_rd_addr[2][h][bank] = par_word_s2[bank] + (CbAddrW + 1)'(cfg.cb_base);
        ext_rd_en[h][bank] = sys_en_s2[h][bank] && !issue_s2.no_apr;
        ext_rd_addr[h][bank] = ExtAddrW'(sys_word_s2[h][bank]);
      end
    end
  end

  // s3: bank data into the read networks
  logic valid_s3;
  issue_t issue_s3;
  logic swap_s3;
  logic [NumSiso-1:0] active_s3;
  logic [1:0][NumSiso-1:0][BankBits-1:0] sys_sel_s3;
  logic [NumSiso-1:0][BankBits-1:0] par_sel_s3;
  sys_ext_t [1:0][NumSiso-1:0] sys_ext_in;
  logic [1:0][NumSiso-1:0][ChW-1:0] par_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      issue_s3   <= issue_s2;
      swap_s3    <= swap_s2;
      active_s3  <= active_s2;
      sys_sel_s3 <= sys_sel_s2;
      par_sel_s3 <= par_sel_s2;
    end
  end

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        sys_ext_in[h][bank] = '{ext: ext_rd_data[h][bank], sys: cb_dec_rd_data[0][h][bank]};
        par_in[h][bank] = issue_s3.half ? cb_dec_rd_data[2][h][bank] : cb_dec_rd_data[1][h][bank];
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
        .sel_valid(valid_s3 ? active_s3 : '0),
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
        .sel_valid(valid_s3 ? active_s3 : '0),
        .out_valid(par_valid[h]),
        .out_data (par_out[h])
    );
  end

  // s4: engine inputs
  logic valid_s4;
  issue_t issue_s4;
  logic swap_s4;
  logic [NumSiso-1:0][1:0][ChW-1:0] engine_sys;
  logic [NumSiso-1:0][1:0][ExtHalfW-1:0] engine_apr;
  logic [NumSiso-1:0][1:0][ChW-1:0] engine_par;
  metrics_t [NumSiso-1:0] init_alpha;
  metrics_t [NumSiso-1:0] init_beta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= valid_s3;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      issue_s4 <= issue_s3;
      swap_s4  <= swap_s3;
    end
  end

  // The first half-iteration of a block has no a-priori input
  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      logic [1:0][ExtHalfW-1:0] apr;
      for (int h = 0; h < Halves; h++) begin
        engine_sys[engine][h] = sys_ext_out[swap_s4?Halves-1-h : h][engine].sys;
        apr[h] = issue_s4.no_apr ? '0 : sys_ext_out[h][engine].ext;
        engine_par[engine][h] = par_out[h][engine];
      end
      engine_apr[engine] = swap_s4 ? swap_symbols(apr) : apr;
    end
  end

  // Engines
  logic [NumSiso-1:0] out_valid;
  logic [NumSiso-1:0] out_last;
  logic [NumSiso-1:0][1:0][ExtHalfW-1:0] out_ext;
  logic [NumSiso-1:0][1:0] out_hd;
  logic [NumSiso-1:0] out_beta_valid;
  metrics_t [NumSiso-1:0] out_beta;
  logic [NumSiso-1:0] out_alpha_valid;
  metrics_t [NumSiso-1:0] out_alpha;

  mct_siso_array #(
      .NumSiso(NumSiso)
  ) u_array (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_algo       (cfg.algo),
      .cfg_scale      (cfg.scale),
      .cfg_code       (cfg.code),
      .cfg_p          (cfg.p),
      .fence_mask     (fence_mask),
      .pass_base      (issue_s4.pass_base),
      .in_valid       (valid_s4),
      .in_first       (issue_s4.first),
      .in_last        (issue_s4.last),
      .in_lane_first  (issue_s4.lane_first),
      .in_lane_last   (issue_s4.lane_last),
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
      .engine_rank    (engine_rank),
      .engine_active  (engine_active),
      .unfenced_count (unfenced_count),
      .idle           (engine_idle)
  );

  // Boundary values
  logic bnd_idle;

  mct_bnd_store #(
      .NumSiso(NumSiso)
  ) u_bnd_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_code       (cfg.code),
      .cfg_p          (cfg.p),
      .fence_mask     (fence_mask),
      .engine_rank    (engine_rank),
      .rd_valid       (valid_s1 && issue_s1.first),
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
  window_t window_push;
  logic window_empty;
  logic window_full;
  logic [$clog2(WindowDepth+1)-1:0] window_count;
  logic [LoadDelay-1:0] load_delay_q;
  logic [4:0] replay_q;
  logic [LaneCountW-1:0] write_pass_base_q;

  assign window_push = '{
          state: read_state,
          pass_base: issue.pass_base,
          steps: issue.lane_last ? cfg.last_window_r4 : 5'(WindowR4),
          half: issue.half
      };
  assign write_load = load_delay_q[LoadDelay-1];
  assign write_backward = (replay_q > 5'd1);

  mct_fifo #(
      .Width($bits(window_t)),
      .Depth(WindowDepth)
  ) u_window_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue_valid && issue.last),
      .push_data(window_push),
      .pop      (write_load),
      .head_data(write_window),
      .empty    (window_empty),
      .full     (window_full),
      .count    (window_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_delay_q <= '0;
      replay_q <= '0;
    end else begin
      load_delay_q <= {load_delay_q[LoadDelay-2:0], issue_valid && issue.last};
      if (write_load) replay_q <= write_window.steps;
      else if (replay_q != '0) replay_q <= replay_q - 1'b1;
    end
  end

  // The write unit takes the half of the next window once the current replay ends, which
  // is well before that window loads whenever the half changes
  always_ff @(posedge clk) begin
    if (write_load) write_pass_base_q <= write_window.pass_base;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_half_q <= 1'b0;
    else if (replay_q == '0 && !window_empty) write_half_q <= write_window.half;
  end

  // w1: replayed addresses, one cycle ahead of the selects
  logic valid_w1;
  logic half_w1;
  logic swap_w1;
  logic [LaneCountW-1:0] pass_base_w1;
  logic [1:0][RowW-1:0] row_w1;
  logic [1:0][NumSiso-1:0][SisoIdW-1:0] sub_w1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_w1 <= 1'b0;
    else valid_w1 <= (replay_q != '0);
  end

  always_ff @(posedge clk) begin
    if (replay_q != '0) begin
      half_w1 <= write_half_q;
      swap_w1 <= db_mode && write_half_q && agu_couple_odd[2];
      pass_base_w1 <= write_pass_base_q;
      row_w1 <= {write_row_odd, write_row_even};
      sub_w1 <= {write_sub_odd, write_sub_even};
    end
  end

  // w2: selects and bank addresses, aligned with the engine outputs
  logic [1:0][NumSiso-1:0][BankBits-1:0] wr_sel_w1;
  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_addr_w1;
  logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_word_w1;
  logic [1:0][GroupW-1:0] group_w1;

  for (genvar h = 0; h < Halves; h++) begin : g_wr_half
    logic [RowW-1:0] chunk_base;

    assign chunk_base  = (row_w1[h] >> ChunkRowBits) * RowW'(cfg.p);
    assign group_w1[h] = GroupW'((row_w1[h] >> BankBits) & RowW'(Groups - 1));

    for (genvar engine = 0; engine < NumSiso; engine++) begin : g_engine
      logic [SisoIdW-1:0] lane_index;

      assign lane_index = SisoIdW'(pass_base_w1 + engine_rank[engine]);
      assign wr_sel_w1[h][engine] = bank_t'(row_w1[h]) + bank_t'(sub_w1[h][lane_index]);
    end

    for (genvar bank = 0; bank < NumSiso; bank++) begin : g_bank
      bank_t sub;

      assign sub = bank_sub(bank_t'(bank), bank_t'(row_w1[h]));
      assign ext_addr_w1[h][bank] = ExtAddrW'(bank_word(row_w1[h], sub, cfg.p));
      assign hd_word_w1[h][bank] = HdWordW'(chunk_base + RowW'(sub));
    end
  end

  logic valid_w2;
  logic half_w2;
  logic swap_w2;
  logic [1:0][NumSiso-1:0][BankBits-1:0] wr_sel_w2;
  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_addr_w2;
  logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_word_w2;
  logic [1:0][GroupW-1:0] group_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_w2 <= 1'b0;
    else valid_w2 <= valid_w1;
  end

  always_ff @(posedge clk) begin
    if (valid_w1) begin
      half_w2 <= half_w1;
      swap_w2 <= swap_w1;
      wr_sel_w2 <= wr_sel_w1;
      ext_addr_w2 <= ext_addr_w1;
      hd_word_w2 <= hd_word_w1;
      group_w2 <= group_w1;
    end
  end

  // w3: write networks to the banks
  ext_hd_t [1:0][NumSiso-1:0] wr_in;
  logic [1:0][NumSiso-1:0] wr_out_valid;
  ext_hd_t [1:0][NumSiso-1:0] wr_out;

  always_comb begin
    for (int engine = 0; engine < NumSiso; engine++) begin
      logic [1:0][ExtHalfW-1:0] ext;
      ext = swap_w2 ? swap_symbols(out_ext[engine]) : out_ext[engine];
      for (int h = 0; h < Halves; h++) begin
        wr_in[h][engine] = '{ext: ext[h], hd: out_hd[engine][swap_w2?Halves-1-h : h]};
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

  logic valid_w3;
  logic half_w3;
  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_addr_w3;
  logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_word_w3;
  logic [1:0][GroupW-1:0] group_w3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_w3 <= 1'b0;
    else valid_w3 <= valid_w2;
  end

  always_ff @(posedge clk) begin
    if (valid_w2) begin
      half_w3 <= half_w2;
      ext_addr_w3 <= ext_addr_w2;
      hd_word_w3 <= hd_word_w2;
      group_w3 <= group_w2;
    end
  end

  // Extrinsic memory and hard decisions
  logic [1:0][NumSiso-1:0][ExtHalfW-1:0] ext_wr_data;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        ext_wr_data[h][bank] = wr_out[h][bank].ext;
        hd_wr_bit[h][bank] = wr_out[h][bank].hd;
        hd_wr_en[h][bank] = wr_out_valid[h][bank] && half_w3;
      end
    end
  end

  assign hd_wr_word  = hd_word_w3;
  assign hd_wr_group = group_w3;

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

  // Nothing in flight between the sequencer and the memories
  assign pipe_idle = !valid_s1 && !valid_s2 && !valid_s3 && !valid_s4 && window_empty &&
      (load_delay_q == '0) && (replay_q == '0) && !valid_w1 && !valid_w2 && !valid_w3 &&
      bnd_idle && (&engine_idle) && !(|out_valid);

  /* verilator lint_off UNUSEDSIGNAL */
  // Unused outputs of shared units, and status that only the checker watches
  logic unused_outputs;
  assign unused_outputs = ^{engine_active, out_last, tail_ready, par_state, par_row_odd,
                            par_sub_even, par_sub_odd, write_state, sys_ext_valid, par_valid,
                            window_full, window_count, cfg, issue_s4, agu_couple_odd,
                            agu_enc_couple_odd};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
