// Write side of the decoder core: window replay, write address units and write networks
//
// Each window's outputs are addressed by replaying the window backwards on the write
// address unit of every segment of its block's group, which loads its slice of the read
// state saved at the window's last step. Every context has its own window FIFO, load delay,
// replay count and stages w1 to w3, so packed blocks write on their own, and every bank
// port takes its word and decision column from the group of its segment's owner.
module mct_dec_write
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso  = SisoMax,
    localparam int unsigned Segments = pack_segments(NumSiso),
    localparam int unsigned CtxW     = (Segments > 1) ? $clog2(Segments) : 1,
    localparam int unsigned BankBits = (NumSiso > 1) ? $clog2(NumSiso) : 1,
    localparam int unsigned BankRows = ChunkRows / NumSiso,
    localparam int unsigned IndexW   = (BankRows > 1) ? $clog2(BankRows) : 1,
    localparam int unsigned HdWordW  = $clog2(hd_words(NumSiso)),
    localparam int unsigned ShiftW   = 3,
    localparam int unsigned Halves   = 2
) (
    input logic clk,
    input logic rst_n,

    // Blocks, and the owner and group of every segment. Only a few fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_cfg_t [Segments-1:0] ctx_cfg,
    input dec_cfg_t [Segments-1:0] seg_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Segments-1:0][CtxW-1:0] seg_owner,
    input logic [Segments-1:0] seg_owned,
    input logic [Segments-1:0][SisoIdW-1:0] seg_lane_base,
    input logic [Segments-1:0][BankBits-1:0] seg_base,
    input logic [Segments-1:0][BankBits-1:0] seg_mask,
    input logic [Segments-1:0][ShiftW-1:0] seg_shift,
    input logic [NumSiso-1:0][LaneCountW-1:0] engine_rank,

    // Steps from the sequencer, and the read units' state in the same cycle
    input logic [Segments-1:0] issue_valid,
    input issue_t [Segments-1:0] issue,
    input qpp_state_t [Segments-1:0] read_state,

    // Engine results
    input logic [NumSiso-1:0] out_valid,
    input logic [NumSiso-1:0][1:0][ExtHalfW-1:0] out_ext,
    input logic [NumSiso-1:0][1:0] out_hd,

    // Extrinsic and hard-decision writes
    output logic [1:0][NumSiso-1:0] ext_wr_en,
    output logic [1:0][NumSiso-1:0][ExtAddrW-1:0] ext_wr_addr,
    output logic [1:0][NumSiso-1:0][ExtHalfW-1:0] ext_wr_data,
    output logic [1:0][NumSiso-1:0] hd_wr_en,
    output logic [1:0][NumSiso-1:0] hd_wr_bit,
    output logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word,
    output logic [1:0][NumSiso-1:0][IndexW-1:0] hd_wr_index,

    // Write selects and swaps of stage w2, and nothing in flight per context
    output logic [1:0][NumSiso-1:0][BankBits-1:0] wr_sel_w2,
    output logic [Segments-1:0] swap_w2,
    output logic [Segments-1:0] idle
);

  localparam int unsigned SegmentSize = NumSiso / Segments;
  localparam int unsigned ChunkRowBits = $clog2(ChunkRows);
  localparam int unsigned ReadLat = 4;
  localparam int unsigned LoadDelay = ReadLat + SisoOutLat - 3;
  localparam int unsigned WindowDepth = 4;

  typedef logic [BankBits-1:0] bank_t;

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

  logic [Segments-1:0] db_mode;
  logic [Segments-1:0] write_load;
  logic [Segments-1:0] write_backward;
  logic [Segments-1:0] write_half_q;
  window_t [Segments-1:0] write_window;

  for (genvar j = 0; j < Segments; j++) begin : g_code
    assign db_mode[j] = (ctx_cfg[j].code == CODE_DB);
  end

  // Write address units, one per segment
  logic [Segments-1:0][1:0][RowW-1:0] write_row;
  logic [Segments-1:0][1:0][SegmentSize-1:0][SisoIdW-1:0] write_sub;
  logic [Segments-1:0] couple_odd;

  for (genvar s = 0; s < Segments; s++) begin : g_agu
    logic [CtxW-1:0] owner;
    qpp_state_t load_state;
    qpp_state_t state;
    logic [3:0] enc_couple_odd;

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
        .state         (state),
        .row_even      (write_row[s][0]),
        .row_odd       (write_row[s][1]),
        .sub_even      (write_sub[s][0]),
        .sub_odd       (write_sub[s][1]),
        .couple_odd    (couple_odd[s]),
        .enc_couple_odd(enc_couple_odd)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // The replay needs only the rows and sub-blocks
    logic unused_agu;
    assign unused_agu = ^{state, enc_couple_odd};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Windows waiting for their replay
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
        swap_w1[j] <= db_mode[j] && write_half_q[j] && couple_odd[j];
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

  // Extrinsic and hard-decision write ports
  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        ext_wr_data[h][bank] = wr_out[h][bank].ext;
        hd_wr_bit[h][bank] = wr_out[h][bank].hd;
        hd_wr_en[h][bank] = wr_out_valid[h][bank] && half_w3[seg_owner[bank/SegmentSize]];
      end
    end
  end

  assign ext_wr_en   = wr_out_valid;
  assign ext_wr_addr = ext_addr_w3;
  assign hd_wr_word  = hd_word_w3;
  assign hd_wr_index = hd_index_w3;

  // Nothing of a context in flight
  for (genvar j = 0; j < Segments; j++) begin : g_idle
    assign idle[j] = window_empty[j] && (load_delay_q[j] == '0) && !replaying[j] &&
        !valid_w1[j] && !valid_w2[j] && !valid_w3[j];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // FIFO status for the checker
  logic unused_fifo;
  assign unused_fifo = ^{window_full, window_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
