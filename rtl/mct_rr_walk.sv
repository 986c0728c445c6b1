// Combine pass and HARQ-out read of the rate-recovery buffer.
//
// We walk the circular buffer in groups of positions that never leave one bus
// beat or one interleaver column, so every group is a run of consecutive
// addresses in each array and hits distinct banks. The first pass starts at k0
// and writes every position once (HARQ-in or zero plus the next LLR), later
// passes read, add and write back until E values are used. HARQ-out beats are
// rebuilt either from the first pass itself, when it is the only one, or from a
// separate pass that reads every position in order.
module mct_rr_walk
  import mct_pkg::*;
  import mct_rr_pkg::*;
#(
    parameter int unsigned AxiDataW = 256,
    parameter int unsigned BufAddrW = 8
) (
    input logic clk,
    input logic rst_n,

    // Job values, stable during a pass
    input logic [       RowsW-1:0]            cfg_rows,
    input logic [        NcbW-1:0]            cfg_kpi,
    input logic [        NcbW-1:0]            cfg_kw,
    input logic [        NcbW-1:0]            cfg_ncb,
    input logic [        NcbW-1:0]            cfg_k0,
    input logic [          EW-1:0]            cfg_e,
    input logic                               cfg_combine,
    input logic [SubblockCols-1:0][RowsW-1:0] cfg_null_rows,
    input logic [SubblockCols-1:0]            cfg_v2_first_null,
    input logic [SubblockCols-1:0]            cfg_v2_last_null,
    input logic [             4:0]            cfg_k0_col,
    input logic [        NcbW-1:0]            cfg_k0_col_start,
    input logic                               cfg_k0_region,
    input logic                               cfg_hout_stream,

    // Pass control
    input  logic flush,
    input  logic walk_start,
    input  logic hout_start,
    input  logic kill,
    output logic walk_done,
    output logic hout_done,

    // LLR and HARQ-in beats
    input  logic                llr_valid,
    output logic                llr_ready,
    input  logic [AxiDataW-1:0] llr_data,
    input  logic                hin_valid,
    output logic                hin_ready,
    input  logic [AxiDataW-1:0] hin_data,

    // HARQ-out beats
    output logic                hout_valid,
    input  logic                hout_ready,
    output logic [AxiDataW-1:0] hout_data,

    // Rate-recovery buffer, three arrays of 32 banks
    output logic [2:0][SubblockCols-1:0]               buf_rd_en,
    output logic [2:0][SubblockCols-1:0][BufAddrW-1:0] buf_rd_addr,
    input  logic [2:0][SubblockCols-1:0][   SoftW-1:0] buf_rd_data,
    output logic [2:0][SubblockCols-1:0]               buf_wr_en,
    output logic [2:0][SubblockCols-1:0][BufAddrW-1:0] buf_wr_addr,
    output logic [2:0][SubblockCols-1:0][   SoftW-1:0] buf_wr_data
);

  localparam int unsigned Lanes = AxiDataW / 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned LaneCntW = LaneW + 1;
  localparam int unsigned BlockLanes = 8;
  localparam int unsigned Blocks = Lanes / BlockLanes;
  localparam int unsigned SignedW = NcbW + 2;
  localparam int unsigned ABaseW = KW;
  localparam int unsigned HoutDepth = 8;
  localparam int unsigned HoutCntW = $clog2(HoutDepth + 1);
  localparam logic [SoftW-1:0] HarqMin = SoftW'(8'h80);
  localparam logic [SoftW-1:0] HarqMinRead = SoftW'(-SoftMax);

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_FIRST,
    GEN_MORE,
    GEN_DRAIN,
    GEN_HOUT
  } gen_state_e;

  // Group as generated
  typedef struct packed {
    walk_mode_e mode;
    logic [NcbW-1:0] beat_base;
    logic [LaneCntW-1:0] lane_lo;
    logic [LaneCntW-1:0] lane_hi;
    logic region;
    logic [4:0] col;
    logic [NcbW-1:0] col_start;
    logic beat_last;
  } group_t;

  // Group with its lane limits as scalars
  typedef struct packed {
    walk_mode_e mode;
    logic [LaneCntW-1:0] lane_lo;
    logic [LaneCntW-1:0] lane_hi;
    logic region;
    logic beat_last;
    logic signed [SignedW-1:0] null_limit;
    logic v2_first_en;
    logic signed [SignedW-1:0] v2_first_lane;
    logic v2_last_en;
    logic signed [SignedW-1:0] v2_last_lane;
    logic signed [SignedW-1:0] ncb_limit;
    logic [ABaseW-1:0] a_base;
  } scalars_t;

  // Generator
  gen_state_e gen_state_q;
  logic gen_hout_q;
  logic [NcbW-1:0] pos_q;
  logic [NcbW-1:0] seg_end_q;
  logic second_seg_q;
  logic [4:0] col_q;
  logic [NcbW-1:0] col_start_q;
  logic [NcbW-1:0] col_end_q;
  logic region_q;
  logic [HoutCntW-1:0] hout_credit_q;

  logic [NcbW-1:0] rows_ext;
  logic [NcbW-1:0] col_step;
  logic [NcbW-1:0] beat_base;
  logic [NcbW-1:0] beat_end;
  logic [NcbW-1:0] group_end;
  logic gen_active;
  logic gen_emit;
  logic advance;
  logic pipe_empty;
  logic exhausted;
  logic hout_end;
  logic hout_beat_pop;
  logic hout_counted;
  group_t group;

  // Stage registers
  logic s0_valid_q;
  group_t s0_q;
  logic s1_valid_q;
  scalars_t s1_q;
  logic s2_valid_q;
  walk_tag_t s2_tag_q;
  logic [Lanes-1:0] s2_group_q;
  logic [Lanes-1:0] s2_live_q;
  logic s3_valid_q;
  walk_tag_t s3_tag_q;
  logic [Lanes-1:0] s3_group_q;
  logic [Lanes-1:0] s3_live_q;
  logic [Lanes-1:0][3:0] s3_local_q;
  logic [Blocks-1:0][3:0] s3_block_q;
  logic s4_valid_q;
  walk_tag_t s4_tag_q;
  logic [Lanes-1:0] s4_group_q;
  logic [Lanes-1:0] s4_live_q;
  logic [Lanes-1:0][LaneCntW-1:0] s4_prefix_q;
  logic [LaneCntW-1:0] s4_total_q;

  // Issue
  logic [EW-1:0] remaining_q;
  logic [LaneCntW-1:0] remaining_cap;
  logic [Lanes-1:0] consume;
  logic [LaneCntW-1:0] take_count;
  logic [Lanes-1:0][7:0] llr_window;
  logic [LaneW+1:0] llr_avail;
  logic hin_needed;
  logic s4_ready;
  logic s4_fire;
  logic [AxiDataW-1:0] hin_head;
  logic hin_empty;
  logic hin_full;
  logic [Lanes-1:0][SoftW-1:0] issue_llr;
  logic [Lanes-1:0][SoftW-1:0] issue_init;
  logic banks_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // HARQ-in uses the full flag of its FIFO only
  logic [1:0] hin_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rows_ext = NcbW'(cfg_rows);
  assign gen_active = (gen_state_q == GEN_FIRST) || (gen_state_q == GEN_MORE) ||
                      (gen_state_q == GEN_HOUT);
  assign pipe_empty = !(s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q ||
                        banks_busy);
  assign hout_beat_pop = hout_valid && hout_ready;
  assign exhausted = (remaining_q == '0);
  assign hout_end = gen_hout_q && (gen_state_q == GEN_IDLE) && pipe_empty;
  assign s4_ready = !s4_valid_q || s4_fire;
  assign advance = s4_ready;

  // Group bounds
  assign col_step = region_q ? {rows_ext[NcbW-2:0], 1'b0} : rows_ext;
  assign beat_base = {pos_q[NcbW-1:LaneW], LaneW'(0)};
  assign beat_end = beat_base + NcbW'(Lanes);

  always_comb begin
    group_end = beat_end;
    if (seg_end_q < group_end) begin
      group_end = seg_end_q;
    end
    if (col_end_q < group_end) begin
      group_end = col_end_q;
    end
  end

  always_comb begin
    group.mode = (gen_state_q == GEN_HOUT) ? MODE_HOUT :
                 (gen_state_q == GEN_MORE) ? MODE_MORE : MODE_FIRST;
    group.beat_base = beat_base;
    group.lane_lo = LaneCntW'(pos_q - beat_base);
    group.lane_hi = LaneCntW'(group_end - beat_base);
    group.region = region_q;
    group.col = col_q;
    group.col_start = col_start_q;
    group.beat_last = (group_end == beat_end) || (group_end == seg_end_q);
  end

  // The first pass feeds HARQ-out directly when no later pass changes the buffer
  assign hout_counted = (gen_state_q == GEN_HOUT) ||
      ((gen_state_q == GEN_FIRST) && cfg_hout_stream);

  assign gen_emit = gen_active && advance && !kill &&
                    !(hout_counted && (hout_credit_q == HoutCntW'(HoutDepth))) &&
                    !((gen_state_q == GEN_MORE) && exhausted);

  // Generator state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q  <= GEN_IDLE;
      gen_hout_q   <= 1'b0;
      pos_q        <= '0;
      seg_end_q    <= '0;
      second_seg_q <= 1'b0;
      col_q        <= '0;
      col_start_q  <= '0;
      col_end_q    <= '0;
      region_q     <= 1'b0;
    end else if (kill) begin
      gen_state_q <= GEN_IDLE;
      gen_hout_q  <= 1'b0;
    end else if (walk_start || hout_start) begin
      gen_state_q <= walk_start ? GEN_FIRST : GEN_HOUT;
      gen_hout_q <= hout_start;
      pos_q <= walk_start ? cfg_k0 : '0;
      seg_end_q <= cfg_kw;
      second_seg_q <= walk_start && (cfg_k0 != '0);
      col_q <= walk_start ? cfg_k0_col : '0;
      col_start_q <= walk_start ? cfg_k0_col_start : '0;
      col_end_q    <= walk_start ?
          cfg_k0_col_start + (cfg_k0_region ? {rows_ext[NcbW-2:0], 1'b0} : rows_ext) : rows_ext;
      region_q <= walk_start && cfg_k0_region;
    end else begin
      if (hout_end) begin
        gen_hout_q <= 1'b0;
      end
      case (gen_state_q)
        GEN_FIRST, GEN_MORE, GEN_HOUT: begin
          if ((gen_state_q == GEN_MORE) && exhausted && advance) begin
            gen_state_q <= GEN_DRAIN;
          end else if (gen_emit) begin
            pos_q <= group_end;
            if (group_end == seg_end_q) begin
              // Jump to position 0 for the part of the circle below k0
              pos_q        <= '0;
              col_q        <= '0;
              col_start_q  <= '0;
              col_end_q    <= rows_ext;
              region_q     <= 1'b0;
              seg_end_q    <= cfg_k0;
              second_seg_q <= 1'b0;
              if (!second_seg_q) begin
                gen_state_q <= (gen_state_q == GEN_HOUT) ? GEN_IDLE : GEN_DRAIN;
              end
            end else if (group_end == col_end_q) begin
              if (!region_q && (col_q == 5'd31)) begin
                region_q    <= 1'b1;
                col_q       <= '0;
                col_start_q <= cfg_kpi;
                col_end_q   <= cfg_kpi + {rows_ext[NcbW-2:0], 1'b0};
              end else begin
                col_q       <= col_q + 1'b1;
                col_start_q <= col_end_q;
                col_end_q   <= col_end_q + col_step;
              end
            end
          end
        end
        GEN_DRAIN: begin
          if (pipe_empty) begin
            if (!exhausted) begin
              // Another pass over the circle, read-modify-write from k0
              gen_state_q <= GEN_MORE;
              pos_q <= cfg_k0;
              seg_end_q <= cfg_ncb;
              second_seg_q <= (cfg_k0 != '0);
              col_q <= cfg_k0_col;
              col_start_q <= cfg_k0_col_start;
              col_end_q    <= cfg_k0_col_start +
                  (cfg_k0_region ? {rows_ext[NcbW-2:0], 1'b0} : rows_ext);
              region_q <= cfg_k0_region;
            end else begin
              gen_state_q <= GEN_IDLE;
            end
          end
        end
        default: begin
          gen_state_q <= GEN_IDLE;
        end
      endcase
    end
  end

  // Pass ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done <= 1'b0;
      hout_done <= 1'b0;
    end else begin
      walk_done <= !kill && (gen_state_q == GEN_DRAIN) && pipe_empty && exhausted;
      hout_done <= !kill && hout_end;
    end
  end

  // HARQ-out credit: beats generated and not yet taken from the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hout_credit_q <= '0;
    end else if (walk_start || hout_start) begin
      hout_credit_q <= '0;
    end else begin
      hout_credit_q <= hout_credit_q
          + HoutCntW'(gen_emit && hout_counted && group.beat_last)
          - HoutCntW'(hout_beat_pop);
    end
  end

  // Stage 0, the group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else if (kill) begin
      s0_valid_q <= 1'b0;
    end else if (advance) begin
      s0_valid_q <= gen_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && gen_emit) begin
      s0_q <= group;
    end
  end

  // Stage 1, lane limits of nulls, fillers and Ncb
  logic signed [SignedW-1:0] rel0;
  logic [RowsW-1:0] null_rows;
  logic signed [SignedW-1:0] null_rows_ext;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beats start at even offsets from Kpi, so bit 0 is always zero
  logic [ABaseW:0] v12_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ABaseW-1:0] k_lane0;
  scalars_t scalars;

  assign rel0 = SignedW'(s0_q.beat_base) - SignedW'(s0_q.col_start);
  assign null_rows = cfg_null_rows[s0_q.col];
  assign null_rows_ext = s0_q.region ? SignedW'({null_rows, 1'b0}) : SignedW'(null_rows);
  assign v12_index = (ABaseW + 1)'(s0_q.beat_base - cfg_kpi);
  assign k_lane0 = s0_q.region ? v12_index[ABaseW:1] : s0_q.beat_base[ABaseW-1:0];

  always_comb begin
    scalars.mode = s0_q.mode;
    scalars.lane_lo = s0_q.lane_lo;
    scalars.lane_hi = s0_q.lane_hi;
    scalars.region = s0_q.region;
    scalars.beat_last = s0_q.beat_last;
    scalars.null_limit = null_rows_ext - rel0;
    scalars.v2_first_en = s0_q.region && cfg_v2_first_null[s0_q.col];
    scalars.v2_first_lane = SignedW'(1) - rel0;
    scalars.v2_last_en = s0_q.region && cfg_v2_last_null[s0_q.col];
    scalars.v2_last_lane = SignedW'({rows_ext, 1'b0}) - SignedW'(1) - rel0;
    scalars.ncb_limit = SignedW'(cfg_ncb) - SignedW'(s0_q.beat_base);
    // Odd row stride R' = R + 1 when R is even, so column j moves by j
    scalars.a_base = k_lane0 + (cfg_rows[0] ? '0 : ABaseW'(s0_q.col));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (kill) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s0_valid_q) begin
      s1_q <= scalars;
    end
  end

  // Stage 2, lane masks
  logic [Lanes-1:0] lane_group;
  logic [Lanes-1:0] lane_live;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [SignedW-1:0] lane_s;
      logic is_null;
      lane_s = SignedW'(lane);
      lane_group[lane] = (LaneCntW'(lane) >= s1_q.lane_lo) && (LaneCntW'(lane) < s1_q.lane_hi);
      if (s1_q.region && lane[0]) begin
        is_null = (s1_q.v2_first_en && (lane_s == s1_q.v2_first_lane)) ||
                  (s1_q.v2_last_en && (lane_s == s1_q.v2_last_lane));
      end else begin
        is_null = lane_s < s1_q.null_limit;
      end
      lane_live[lane] = lane_group[lane] && !is_null && (lane_s < s1_q.ncb_limit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (kill) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s1_valid_q) begin
      s2_tag_q.mode <= s1_q.mode;
      s2_tag_q.region <= s1_q.region;
      s2_tag_q.beat_last <= s1_q.beat_last;
      s2_tag_q.a_base <= s1_q.a_base;
      s2_group_q <= lane_group;
      s2_live_q <= (s1_q.mode == MODE_HOUT) ? '0 : lane_live;
    end
  end

  // Stage 3, prefix counts within blocks of eight lanes
  logic [ Lanes-1:0][3:0] local_prefix;
  logic [Blocks-1:0][3:0] block_total;

  always_comb begin
    for (int block = 0; block < Blocks; block++) begin
      logic [3:0] sum;
      sum = '0;
      for (int lane = 0; lane < BlockLanes; lane++) begin
        local_prefix[block*BlockLanes+lane] = sum;
        sum = sum + 4'(s2_live_q[block*BlockLanes+lane]);
      end
      block_total[block] = sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else if (kill) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s2_valid_q) begin
      s3_tag_q   <= s2_tag_q;
      s3_group_q <= s2_group_q;
      s3_live_q  <= s2_live_q;
      s3_local_q <= local_prefix;
      s3_block_q <= block_total;
    end
  end

  // Stage 4, full prefix counts
  logic [Lanes-1:0][LaneCntW-1:0] prefix;
  logic [LaneCntW-1:0] total;

  always_comb begin
    logic [LaneCntW-1:0] offset;
    offset = '0;
    for (int block = 0; block < Blocks; block++) begin
      for (int lane = 0; lane < BlockLanes; lane++) begin
        prefix[block*BlockLanes+lane] = offset + LaneCntW'(s3_local_q[block*BlockLanes+lane]);
      end
      offset = offset + LaneCntW'(s3_block_q[block]);
    end
    total = offset;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else if (kill) begin
      s4_valid_q <= 1'b0;
    end else if (advance) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s3_valid_q) begin
      s4_tag_q <= s3_tag_q;
      s4_group_q <= s3_group_q;
      s4_live_q <= s3_live_q;
      s4_prefix_q <= prefix;
      s4_total_q <= total;
    end
  end

  // Issue: wait for the LLR bytes and the HARQ-in beat of the group
  mct_rr_llr_align #(
      .AxiDataW(AxiDataW)
  ) u_llr_align (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush || kill),
      .in_valid  (llr_valid),
      .in_ready  (llr_ready),
      .in_data   (llr_data),
      .window    (llr_window),
      .avail     (llr_avail),
      .take      (s4_fire),
      .take_count(take_count)
  );

  mct_fifo #(
      .Depth(2),
      .Width(AxiDataW)
  ) u_hin_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || kill),
      .push     (hin_valid && !hin_full),
      .push_data(hin_data),
      .pop      (s4_fire && hin_needed && s4_tag_q.beat_last),
      .head_data(hin_head),
      .empty    (hin_empty),
      .full     (hin_full),
      .count    (hin_count)
  );

  assign hin_ready = !hin_full;
  assign hin_needed = cfg_combine && (s4_tag_q.mode == MODE_FIRST);
  assign remaining_cap = (remaining_q < EW'(Lanes)) ? LaneCntW'(remaining_q) : LaneCntW'(Lanes);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      consume[lane] = s4_live_q[lane] && (s4_prefix_q[lane] < remaining_cap);
    end
    take_count = (s4_total_q < remaining_cap) ? s4_total_q : remaining_cap;
  end

  assign s4_fire = s4_valid_q && !kill &&
                   ((LaneW + 2)'(take_count) <= llr_avail) && (!hin_needed || !hin_empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (walk_start) begin
      remaining_q <= cfg_e;
    end else if (s4_fire) begin
      remaining_q <= remaining_q - EW'(take_count);
    end
  end

  // A HARQ-in byte of -128 is read as -127, so an untouched position never writes it back
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [SoftW-1:0] harq_byte;
      harq_byte = hin_head[lane*8+:8];
      if (harq_byte == HarqMin) begin
        harq_byte = HarqMinRead;
      end
      issue_llr[lane]  = llr_window[s4_prefix_q[lane][LaneW-1:0]];
      issue_init[lane] = (hin_needed && s4_live_q[lane]) ? harq_byte : '0;
    end
  end

  // Buffer read-modify-write and HARQ-out beats
  mct_rr_walk_banks #(
      .AxiDataW (AxiDataW),
      .BufAddrW (BufAddrW),
      .HoutDepth(HoutDepth)
  ) u_banks (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_hout_stream(cfg_hout_stream),
      .flush          (walk_start || hout_start),
      .kill           (kill),
      .busy           (banks_busy),
      .issue_valid    (s4_fire),
      .issue_tag      (s4_tag_q),
      .issue_group    (s4_group_q),
      .issue_consume  (consume),
      .issue_llr      (issue_llr),
      .issue_init     (issue_init),
      .hout_valid     (hout_valid),
      .hout_ready     (hout_ready),
      .hout_data      (hout_data),
      .buf_rd_en      (buf_rd_en),
      .buf_rd_addr    (buf_rd_addr),
      .buf_rd_data    (buf_rd_data),
      .buf_wr_en      (buf_wr_en),
      .buf_wr_addr    (buf_wr_addr),
      .buf_wr_data    (buf_wr_data)
  );

endmodule
