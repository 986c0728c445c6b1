// Bit selection over the circular buffer and packing of the output beats
//
// The walk moves in runs down one column of the matrices: up to 32 rows of
// v0, or up to 16 rows of v1 and v2 interleaved, and never past Ncb, where
// it wraps to position 0. Each run becomes 32 slots with a keep mask that
// drops nulls, values outside the run and the skipped first value of an odd
// start. The next stage compacts the kept values, and the packer appends them
// to the beat under construction and stops after exactly E values. A flush
// ends the job at once with one last beat, which the writer drops.
module mct_enc_select
  import mct_pkg::*;
  import mct_enc_pkg::*;
#(
    parameter int unsigned AxiDataW = 256
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  logic      [       RowsW-1:0]              cfg_rows,
    input  logic      [          KW-1:0]              cfg_kpi,
    input  logic      [         NdW-1:0]              cfg_nd,
    input  logic      [          KW-1:0]              cfg_filler,
    input  logic      [        NcbW-1:0]              cfg_ncb,
    input  logic      [          EW-1:0]              cfg_e,
    input  enc_walk_t                                 cfg_walk,
    input  logic      [SubblockCols-1:0][   ColW-1:0] cfg_colperm,
    input  logic                                      flush,
    output logic                                      busy,
    output logic                                      done,
    output logic      [        ColW-1:0]              rd_col,
    input  logic      [             2:0][RowsMax-1:0] rd_data,
    input  logic                                      push_ready,
    output logic                                      push_valid,
    output logic      [    AxiDataW-1:0]              push_data,
    output logic      [  AxiDataW/8-1:0]              push_strb,
    output logic                                      push_last
);

  localparam int unsigned Slots = 32;
  localparam int unsigned HalfSlots = Slots / 2;
  localparam int unsigned SlotW = $clog2(Slots) + 1;
  localparam int unsigned FillW = $clog2(AxiDataW) + 1;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned WideW = AxiDataW + Slots;
  localparam int unsigned PosW = RowsW + ColW;
  localparam int unsigned LastSlot = SubblockCols - 1;

  function automatic logic [BeatBytes-1:0] strobe_for(input logic [FillW-1:0] bits);
    logic [FillW-1:0] bytes;
    logic [BeatBytes-1:0] strobe;
    bytes = (bits + FillW'(7)) >> 3;
    for (int b = 0; b < BeatBytes; b++) begin
      strobe[b] = (FillW'(b) < bytes);
    end
    return strobe;
  endfunction

  logic go;
  logic active_q;
  logic finish_q;
  logic finish;
  logic closing;
  logic stop_walk;

  assign go   = push_ready;
  assign busy = active_q;

  // Job constants
  logic [RowsW-1:0] rows_q;
  logic [PosW-1:0] last_pos_q;
  logic [NcbW-1:0] ncb_q;
  logic [KW-1:0] null01_q;
  logic [KW-1:0] null2_q;
  logic nd_any_q;
  logic [SubblockCols-1:0][ColW-1:0] colperm_q;

  always_ff @(posedge clk) begin
    if (start) begin
      rows_q <= cfg_rows;
      last_pos_q <= PosW'(cfg_kpi - KW'(1));
      ncb_q <= cfg_ncb;
      null01_q <= KW'(cfg_nd) + cfg_filler;
      null2_q <= (cfg_nd == '0) ? '0 : KW'(cfg_nd - NdW'(1));
      nd_any_q <= (cfg_nd != '0);
      colperm_q <= cfg_colperm;
    end
  end

  // Walk state
  logic walking_q;
  logic region_q;
  logic [ColW-1:0] slot_q;
  logic [RowsW-1:0] row_q;
  logic [ColW-1:0] col_q;
  logic [NcbW-1:0] n0_q;
  logic half_q;

  assign rd_col = col_q;

  // One run
  logic [RowsW-1:0] rows_left;
  logic [SlotW-1:0] span;
  logic [SlotW-1:0] run_slots;
  logic [NcbW-1:0] room;
  logic wrap;
  logic column_end;
  logic [2:0][RowsMax-1:0] shifted;
  logic [Slots-1:0] run_data;
  logic [Slots-1:0] run_keep;

  always_comb begin
    rows_left = rows_q - row_q;
    if (region_q) begin
      span = (rows_left > RowsW'(HalfSlots)) ? SlotW'(HalfSlots) : SlotW'(rows_left);
      run_slots = span << 1;
    end else begin
      span = (rows_left > RowsW'(Slots)) ? SlotW'(Slots) : SlotW'(rows_left);
      run_slots = span;
    end
    room = ncb_q - n0_q;
    wrap = (room <= NcbW'(run_slots));
    column_end = (RowsW'(span) == rows_left);
    for (int stream = 0; stream < 3; stream++) begin
      shifted[stream] = rd_data[stream] >> row_q;
    end
    for (int i = 0; i < Slots; i++) begin
      logic [RowsW-1:0] row;
      logic [PosW-1:0] pos;
      logic in_run;
      logic null_value;
      row = row_q + RowsW'(region_q ? i / 2 : i);
      pos = {row, col_q};
      in_run = (SlotW'(i) < run_slots) && (NcbW'(i) < room) && !(half_q && i == 0);
      if (!region_q) begin
        null_value  = (KW'(pos) < null01_q);
        run_data[i] = shifted[0][i];
      end else if (i % 2 == 0) begin
        null_value  = (KW'(pos) < null01_q);
        run_data[i] = shifted[1][i/2];
      end else begin
        null_value  = (KW'(pos) < null2_q) || (nd_any_q && pos == last_pos_q);
        run_data[i] = shifted[2][i/2];
      end
      run_keep[i] = in_run && !null_value;
    end
  end

  // Walk
  logic [ColW-1:0] slot_next;
  logic region_next;

  always_comb begin
    slot_next   = slot_q;
    region_next = region_q;
    if (wrap) begin
      slot_next   = '0;
      region_next = 1'b0;
    end else if (column_end) begin
      if (!region_q && slot_q == ColW'(LastSlot)) begin
        slot_next   = '0;
        region_next = 1'b1;
      end else begin
        slot_next = slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      region_q <= 1'b0;
      slot_q <= '0;
      row_q <= '0;
      col_q <= '0;
      n0_q <= '0;
      half_q <= 1'b0;
    end else if (start) begin
      walking_q <= 1'b1;
      region_q <= cfg_walk.region;
      slot_q <= cfg_walk.col;
      row_q <= cfg_walk.row;
      col_q <= cfg_colperm[cfg_walk.col];
      n0_q <= cfg_walk.n0;
      half_q <= cfg_walk.half;
    end else if (stop_walk) begin
      walking_q <= 1'b0;
    end else if (walking_q && go) begin
      region_q <= region_next;
      slot_q <= slot_next;
      col_q <= colperm_q[slot_next];
      half_q <= 1'b0;
      if (wrap) begin
        row_q <= '0;
        n0_q  <= '0;
      end else begin
        row_q <= column_end ? '0 : row_q + RowsW'(span);
        n0_q  <= n0_q + NcbW'(run_slots);
      end
    end
  end

  // Run stage
  logic s1_valid_q;
  logic [Slots-1:0] s1_data_q;
  logic [Slots-1:0] s1_keep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (start || stop_walk) begin
      s1_valid_q <= 1'b0;
    end else if (go) begin
      s1_valid_q <= walking_q;
    end
  end

  always_ff @(posedge clk) begin
    if (go && walking_q) begin
      s1_data_q <= run_data;
      s1_keep_q <= run_keep;
    end
  end

  // Compaction stage
  // Each slot counts the kept slots below it on its own, so the place of a
  // value never waits on a chain of 32 additions.
  logic [Slots-1:0] packed_bits;
  logic [SlotW-1:0] packed_count;
  logic [Slots-1:0][SlotW-1:0] place;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      place[i] = SlotW'($countones(s1_keep_q & ((Slots'(1) << i) - Slots'(1))));
    end
    for (int j = 0; j < Slots; j++) begin
      packed_bits[j] = 1'b0;
      for (int i = j; i < Slots; i++) begin
        packed_bits[j] = packed_bits[j] | (s1_keep_q[i] && s1_data_q[i] && place[i] == SlotW'(j));
      end
    end
    packed_count = SlotW'($countones(s1_keep_q));
  end

  logic s2_valid_q;
  logic [Slots-1:0] s2_bits_q;
  logic [SlotW-1:0] s2_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (start || stop_walk) begin
      s2_valid_q <= 1'b0;
    end else if (go) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (go && s1_valid_q) begin
      s2_bits_q  <= packed_bits;
      s2_count_q <= packed_count;
    end
  end

  // Packer
  logic [EW-1:0] left_q;
  logic [AxiDataW-1:0] acc_q;
  logic [FillW-1:0] fill_q;
  logic [SlotW-1:0] take;
  logic last_run;
  logic [Slots-1:0] take_bits;
  logic [WideW-1:0] wide;
  logic [FillW:0] new_fill;
  logic emit;

  always_comb begin
    last_run = (EW'(s2_count_q) >= left_q);
    take = last_run ? SlotW'(left_q) : s2_count_q;
    for (int i = 0; i < Slots; i++) begin
      take_bits[i] = s2_bits_q[i] && (SlotW'(i) < take);
    end
    wide = WideW'(acc_q) | (WideW'(take_bits) << fill_q);
    new_fill = (FillW + 1)'(fill_q) + (FillW + 1)'(take);

    emit = 1'b0;
    finish = 1'b0;
    push_data = wide[AxiDataW-1:0];
    push_strb = '1;
    push_last = 1'b0;
    if (closing) begin
      emit = 1'b1;
      finish = go;
      push_data = acc_q;
      push_strb = strobe_for(fill_q);
      push_last = 1'b1;
    end else if (s2_valid_q) begin
      if (new_fill >= (FillW + 1)'(AxiDataW)) begin
        emit = 1'b1;
      end
      if (last_run && new_fill <= (FillW + 1)'(AxiDataW)) begin
        emit = 1'b1;
        finish = go;
        push_strb = strobe_for(FillW'(new_fill));
        push_last = 1'b1;
      end
    end
  end

  assign push_valid = emit && go;
  assign closing = active_q && (flush || finish_q);
  assign stop_walk = closing || (go && s2_valid_q && last_run);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      finish_q <= 1'b0;
      left_q <= '0;
      fill_q <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        active_q <= 1'b1;
        finish_q <= 1'b0;
        left_q   <= cfg_e;
        fill_q   <= '0;
      end else if (finish) begin
        active_q <= 1'b0;
        finish_q <= 1'b0;
        done <= 1'b1;
      end else if (go && s2_valid_q && !closing) begin
        left_q <= left_q - EW'(take);
        if (new_fill >= (FillW + 1)'(AxiDataW)) begin
          fill_q <= FillW'(new_fill - (FillW + 1)'(AxiDataW));
        end else begin
          fill_q <= FillW'(new_fill);
        end
        if (last_run) begin
          finish_q <= 1'b1;
        end
      end
    end
  end

  // A run that overflows the beat leaves its tail for one more beat
  always_ff @(posedge clk) begin
    if (start) begin
      acc_q <= '0;
    end else if (go && s2_valid_q && !closing) begin
      acc_q <= emit ? AxiDataW'(wide[WideW-1:AxiDataW]) : wide[AxiDataW-1:0];
    end
  end

endmodule
