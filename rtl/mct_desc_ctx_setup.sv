// Derived values of one decode job, computed bit-serially without a divider.
// We first take K/2 modulo every candidate p at once to pick P, then divide
// K by P while reducing f1, f2 and M modulo P from the same bit stream. The
// last phase runs the lane recurrences for the QPP seeds and the two small
// quotients by M, and picks the group size G with its code block region from
// shift-and-add products of P. A job takes about 50 cycles whatever its K. A duo-binary job takes the same path in couples, picks P from
// N/4 and divides its four ARP increments by M where the QPP quotients are.
module mct_desc_ctx_setup
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
#(
    parameter int unsigned NumSiso = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic                       setup_start_valid,
    output logic                       setup_start_ready,
    input  logic  [  KW-1:0]           setup_k,
    input  logic  [  KW-1:0]           setup_f1,
    input  logic  [  KW-1:0]           setup_f2,
    input  logic  [NcbW-1:0]           setup_ncb,
    input  logic  [ RvW-1:0]           setup_rv,
    input  code_e                      setup_code,
    input  logic  [     3:0][DbNW-1:0] setup_increment,

    output logic       setup_done_valid,
    output ctx_setup_t setup_result
);

  localparam int unsigned ScanCycles = HalfKW;
  localparam int unsigned DivideCycles = KW;
  localparam int unsigned QuotientBits = 4;
  localparam int unsigned RepeatW = 7;
  localparam int unsigned LaneStart = QuotientBits + 1;
  // The group pick is ready after LaneCountW + 1 cycles, but the phase lasts at least 18.
  // The small build's job timing at the top level was measured with that length, so we
  // keep it rather than shorten setup by nine cycles.
  localparam int unsigned FinishMin = 18;
  localparam int unsigned FinishCycles =
      (LaneStart + NumSiso > FinishMin) ? LaneStart + NumSiso : FinishMin;
  localparam int unsigned RegionW = HalfKW;
  localparam int unsigned StepW = 5;
  localparam int unsigned ResidueW = SisoIdW + 1;
  localparam int unsigned SpanW = 16;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_SCAN,
    SETUP_PICK,
    SETUP_DIVIDE,
    SETUP_FINISH
  } setup_state_e;

  // One step of a bit-serial residue: (2·r + bit) mod p with r below p
  function automatic logic [ResidueW-1:0] residue_step(logic [ResidueW-1:0] residue, logic bit_in,
                                                       logic [ResidueW-1:0] modulus);
    logic [ResidueW:0] doubled;
    doubled = {residue, bit_in};
    if (doubled >= (ResidueW + 1)'(modulus)) begin
      doubled = doubled - (ResidueW + 1)'(modulus);
    end
    return doubled[ResidueW-1:0];
  endfunction

  // Sum of two residues modulo p
  function automatic logic [ResidueW-1:0] residue_add(
      logic [ResidueW-1:0] a, logic [ResidueW-1:0] b, logic [ResidueW-1:0] modulus);
    logic [ResidueW:0] sum;
    sum = (ResidueW + 1)'(a) + (ResidueW + 1)'(b);
    if (sum >= (ResidueW + 1)'(modulus)) begin
      sum = sum - (ResidueW + 1)'(modulus);
    end
    return sum[ResidueW-1:0];
  endfunction

  setup_state_e             state_q;
  logic         [StepW-1:0] step_q;
  logic                     start;
  logic                     phase_end;

  assign setup_start_ready = (state_q == SETUP_IDLE);
  assign start = setup_start_valid && setup_start_ready;

  always_comb begin
    case (state_q)
      SETUP_SCAN:   phase_end = (int'(step_q) == ScanCycles - 1);
      SETUP_PICK:   phase_end = 1'b1;
      SETUP_DIVIDE: phase_end = (int'(step_q) == DivideCycles - 1);
      SETUP_FINISH: phase_end = (int'(step_q) == FinishCycles - 1);
      default:      phase_end = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SETUP_IDLE;
      step_q <= '0;
      setup_done_valid <= 1'b0;
    end else begin
      setup_done_valid <= (state_q == SETUP_FINISH) && phase_end;
      if (start) begin
        state_q <= SETUP_SCAN;
        step_q  <= '0;
      end else if (phase_end) begin
        step_q <= '0;
        case (state_q)
          SETUP_SCAN:   state_q <= SETUP_PICK;
          SETUP_PICK:   state_q <= SETUP_DIVIDE;
          SETUP_DIVIDE: state_q <= SETUP_FINISH;
          default:      state_q <= SETUP_IDLE;
        endcase
      end else if (state_q != SETUP_IDLE) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Job inputs
  logic [KW-1:0] k_q;
  logic [KW-1:0] f1_q;
  logic [KW-1:0] f2_q;
  logic [RvW-1:0] rv_q;
  logic db_q;
  logic [3:0][DbNW-1:0] increment_q;
  logic [RowsW-1:0] rows;
  logic [NcbW-1:0] kw;

  assign rows = RowsW'((setup_k + KW'(35)) >> 5);
  assign kw   = NcbW'(rows) * NcbW'(96);

  always_ff @(posedge clk) begin
    if (start) begin
      k_q <= setup_k;
      f1_q <= setup_f1;
      f2_q <= setup_f2;
      rv_q <= setup_rv;
      db_q <= (setup_code == CODE_DB);
      increment_q <= setup_increment;
      setup_result.rows <= rows;
      setup_result.ncb <= (setup_ncb == '0) ? kw : setup_ncb;
    end
  end

  // K/2, or N/4, modulo every candidate lane count
  logic [HalfKW-1:0] scan_bits_q;
  logic [NumSiso-1:0][ResidueW-1:0] scan_residue_q;

  always_ff @(posedge clk) begin
    if (start) begin
      scan_bits_q <= (setup_code == CODE_DB) ? HalfKW'(setup_k >> 2) : setup_k[KW-1:1];
      scan_residue_q <= '0;
    end else if (state_q == SETUP_SCAN) begin
      scan_bits_q <= scan_bits_q << 1;
      for (int unsigned lanes = 1; lanes <= NumSiso; lanes++) begin
        scan_residue_q[lanes-1] <=
            residue_step(scan_residue_q[lanes-1], scan_bits_q[HalfKW-1], ResidueW'(lanes));
      end
    end
  end

  // Repeat count of k0: ceil(Ncb / 8R)
  logic [SpanW-1:0] repeat_rest_q;
  logic [SpanW-1:0] repeat_step_q;
  logic [QuotientBits-1:0] repeat_q;

  always_ff @(posedge clk) begin
    if (state_q == SETUP_SCAN && step_q == '0) begin
      repeat_rest_q <= SpanW'(setup_result.ncb) + (SpanW'(setup_result.rows) << 3) - SpanW'(1);
      repeat_step_q <= SpanW'(setup_result.rows) << (3 + QuotientBits - 1);
      repeat_q <= '0;
    end else if (state_q == SETUP_SCAN && int'(step_q) <= QuotientBits) begin
      if (repeat_rest_q >= repeat_step_q) begin
        repeat_rest_q <= repeat_rest_q - repeat_step_q;
      end
      repeat_q <= {repeat_q[QuotientBits-2:0], repeat_rest_q >= repeat_step_q};
      repeat_step_q <= repeat_step_q >> 1;
    end
  end

  // Lane count: the largest p with 2p | K and K/p at least 32, or 4p | N and N/p at least 16
  logic [LaneCountW-1:0] pick_p;
  logic [           5:0] window_steps;

  assign window_steps = db_q ? 6'(DbWindowSteps) : 6'(WindowSteps);

  always_comb begin
    pick_p = LaneCountW'(1);
    for (int unsigned lanes = 2; lanes <= NumSiso; lanes++) begin
      if (scan_residue_q[lanes-1] == '0 && (KW + 6)'(lanes) * (KW + 6)'(window_steps) <=
          (KW + 6)'(k_q)) begin
        pick_p = LaneCountW'(lanes);
      end
    end
  end

  // M = K / P together with f1, f2 and M modulo P
  logic [ResidueW-1:0] p_q;
  logic [KW-1:0] k_bits_q;
  logic [KW-1:0] f1_bits_q;
  logic [KW-1:0] f2_bits_q;
  logic [ResidueW-1:0] divide_rest_q;
  logic [KW-2:0] m_q;
  logic [ResidueW-1:0] m_residue_q;
  logic [ResidueW-1:0] f1_residue_q;
  logic [ResidueW-1:0] f2_residue_q;
  logic [KW-1:0] f_sum_q;
  logic [KW-1:0] f_twice_q;
  logic [RepeatW-1:0] k0_factor_q;
  logic [NcbW-1:0] k0_q;
  logic [ResidueW:0] divide_next;
  logic divide_bit;
  logic [KW-1:0] m_final;

  assign divide_next = {divide_rest_q, k_bits_q[KW-1]};
  assign divide_bit = (divide_next >= (ResidueW + 1)'(p_q));
  assign m_final = {m_q, divide_bit};

  logic [KW:0] f_sum_full;
  logic [KW:0] f_twice_full;

  assign f_sum_full   = (KW + 1)'(f1_q) + (KW + 1)'(f2_q);
  assign f_twice_full = (KW + 1)'(f2_q) << 1;

  always_ff @(posedge clk) begin
    if (state_q == SETUP_PICK) begin
      p_q <= ResidueW'(pick_p);
      k_bits_q <= k_q;
      f1_bits_q <= f1_q;
      f2_bits_q <= f2_q;
      divide_rest_q <= '0;
      m_q <= '0;
      m_residue_q <= '0;
      f1_residue_q <= '0;
      f2_residue_q <= '0;
      k0_q <= '0;
      k0_factor_q <= RepeatW'((RepeatW'(repeat_q) * RepeatW'(rv_q) + RepeatW'(1)) << 1);
      f_sum_q <= (f_sum_full >= (KW + 1)'(k_q)) ? KW'(f_sum_full - (KW + 1)'(k_q)) :
          KW'(f_sum_full);
      f_twice_q <= (f_twice_full >= (KW + 1)'(k_q)) ? KW'(f_twice_full - (KW + 1)'(k_q)) :
          KW'(f_twice_full);
    end else if (state_q == SETUP_DIVIDE) begin
      k_bits_q <= k_bits_q << 1;
      f1_bits_q <= f1_bits_q << 1;
      f2_bits_q <= f2_bits_q << 1;
      divide_rest_q <= divide_bit ? ResidueW'(divide_next - (ResidueW + 1)'(p_q)) :
          ResidueW'(divide_next);
      m_q <= {m_q[KW-3:0], divide_bit};
      m_residue_q <= residue_step(m_residue_q, divide_bit, p_q);
      f1_residue_q <= residue_step(f1_residue_q, f1_bits_q[KW-1], p_q);
      f2_residue_q <= residue_step(f2_residue_q, f2_bits_q[KW-1], p_q);
      if (int'(step_q) < RepeatW) begin
        k0_q <= (k0_q << 1) + (k0_factor_q[RepeatW-1] ? NcbW'(setup_result.rows) : '0);
        k0_factor_q <= k0_factor_q << 1;
      end
    end
  end

  // Finish: g = f2·M mod P, lane seeds and quotients by M
  logic [ResidueW-1:0] g_q;
  logic [QuotientBits-1:0] g_bits_q;
  logic [ResidueW-1:0] lane_value_q;
  logic [ResidueW-1:0] lane_step_q;
  logic [ResidueW-1:0] lane_step_step_q;
  logic [ResidueW-1:0] lane_c_q;
  logic [ResidueW-1:0] lane_c_step_q;
  logic [SpanW-1:0] m_shifted_q;
  logic [QuotientBits-1:0] delta_q_q;
  logic [KW-1:0] delta_r_q;
  logic [QuotientBits-1:0] second_q_q;
  logic [KW-1:0] second_r_q;
  logic [ResidueW+1:0] g_next;
  logic [3:0][SpanW-1:0] arp_rest_q;
  logic [3:0][QuotientBits-1:0] arp_quotient_q;
  logic [ResidueW-1:0] arp_lane_value_q;
  int unsigned lane;

  assign lane = int'(step_q) - LaneStart;

  always_comb begin
    g_next = ((ResidueW + 2)'(g_q) << 1) +
        (g_bits_q[QuotientBits-1] ? (ResidueW + 2)'(f2_residue_q) : '0);
    if (g_next >= ((ResidueW + 2)'(p_q) << 1)) begin
      g_next = g_next - ((ResidueW + 2)'(p_q) << 1);
    end else if (g_next >= (ResidueW + 2)'(p_q)) begin
      g_next = g_next - (ResidueW + 2)'(p_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SETUP_DIVIDE && phase_end) begin
      g_q <= '0;
      g_bits_q <= QuotientBits'(residue_step(m_residue_q, divide_bit, p_q));
      m_shifted_q <= SpanW'(m_final) << (QuotientBits - 1);
      delta_r_q <= f_sum_q;
      second_r_q <= f_twice_q;
      delta_q_q <= '0;
      second_q_q <= '0;
      setup_result.qpp <= '0;
      setup_result.arp <= '0;
      for (int unsigned c = 0; c < 4; c++) begin
        arp_rest_q[c] <= SpanW'(increment_q[c]);
      end
      arp_quotient_q   <= '0;
      arp_lane_value_q <= '0;
    end else if (state_q == SETUP_FINISH) begin
      if (int'(step_q) < QuotientBits) begin
        for (int unsigned c = 0; c < 4; c++) begin
          if (arp_rest_q[c] >= m_shifted_q) begin
            arp_rest_q[c] <= arp_rest_q[c] - m_shifted_q;
          end
          arp_quotient_q[c] <= {arp_quotient_q[c][QuotientBits-2:0], arp_rest_q[c] >= m_shifted_q};
        end
        g_q <= ResidueW'(g_next);
        g_bits_q <= g_bits_q << 1;
        if (SpanW'(delta_r_q) >= m_shifted_q) begin
          delta_r_q <= KW'(SpanW'(delta_r_q) - m_shifted_q);
        end
        if (SpanW'(second_r_q) >= m_shifted_q) begin
          second_r_q <= KW'(SpanW'(second_r_q) - m_shifted_q);
        end
        delta_q_q   <= {delta_q_q[QuotientBits-2:0], SpanW'(delta_r_q) >= m_shifted_q};
        second_q_q  <= {second_q_q[QuotientBits-2:0], SpanW'(second_r_q) >= m_shifted_q};
        m_shifted_q <= m_shifted_q >> 1;
      end

      if (int'(step_q) == QuotientBits) begin
        lane_value_q <= '0;
        lane_step_q <= residue_add(f1_residue_q, g_q, p_q);
        lane_step_step_q <= residue_add(g_q, g_q, p_q);
        lane_c_q <= '0;
        lane_c_step_q <= residue_add(f2_residue_q, f2_residue_q, p_q);
      end

      if (int'(step_q) >= LaneStart && lane < NumSiso) begin
        setup_result.qpp.lane_q0[lane] <= SisoIdW'(lane_value_q);
        setup_result.qpp.lane_c[lane] <= SisoIdW'(lane_c_q);
        lane_value_q <= residue_add(lane_value_q, lane_step_q, p_q);
        lane_step_q <= residue_add(lane_step_q, lane_step_step_q, p_q);
        lane_c_q <= residue_add(lane_c_q, lane_c_step_q, p_q);
        if (db_q && lane < int'(p_q)) begin
          setup_result.arp.lane_q0[lane] <= SisoIdW'(arp_lane_value_q);
        end
        arp_lane_value_q <= residue_add(arp_lane_value_q, f1_residue_q, p_q);
      end

      if (phase_end) begin
        setup_result.qpp.delta_q0 <= delta_q_q;
        setup_result.qpp.delta_r0 <= delta_r_q;
        setup_result.qpp.second_q <= second_q_q;
        setup_result.qpp.second_r <= second_r_q;
        for (int unsigned c = 0; c < 4; c++) begin
          setup_result.arp.increment_q[c] <= SisoIdW'(arp_quotient_q[c]);
          setup_result.arp.increment_r[c] <= DbNW'(arp_rest_q[c]);
        end
      end
    end
  end

  // Group size: the smallest G from S/Q up that covers P and whose layout fits every store.
  // Each candidate multiplies its rows and decision chunks by P, MSB of P first.
  localparam int unsigned Segments = pack_segments(NumSiso);
  localparam int unsigned GroupSizes = $clog2(Segments) + 1;
  localparam int unsigned SegmentLog = $clog2(NumSiso / Segments);
  localparam int unsigned ChunkLog = $clog2(32 / Segments);
  localparam int unsigned RegionCap = region_cap_words(NumSiso);
  localparam int unsigned BankWords = ext_bank_words(NumSiso);
  localparam int unsigned BoundaryWords = bnd_words(NumSiso);
  localparam int unsigned DecisionWords = hd_words(NumSiso);

  logic [RegionW-1:0] region_last_q;
  logic [LaneCountW-1:0] group_p_q;
  logic [GroupSizes-1:0][KW-1:0] region_words_q;
  logic [GroupSizes-1:0][KW-1:0] decision_words_q;
  logic [KW-1:0] boundary_windows_q;
  logic [KW:0] decisions;
  logic [GroupSizes-1:0][KW-1:0] region_rows;
  logic [GroupSizes-1:0][KW-1:0] decision_chunks;
  logic [GroupSizes-2:0] group_fits;
  logic [GroupLogW-1:0] group_pick;
  logic [CbWordsW-1:0] group_region_words;

  assign decisions = db_q ? {setup_result.m, 1'b0} : {1'b0, setup_result.m};

  always_comb begin
    for (int unsigned g = 0; g < GroupSizes; g++) begin
      region_rows[g] = KW'(region_last_q >> (SegmentLog + g)) + KW'(1);
      decision_chunks[g] =
          KW'((decisions + (((KW + 1)'(1) << (ChunkLog + g)) - (KW + 1)'(1))) >> (ChunkLog + g));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SETUP_DIVIDE && phase_end) begin
      // A duo-binary row holds one couple, an LTE row one step pair
      region_last_q <= (db_q ? RegionW'(m_final) : RegionW'(m_final >> 1)) - RegionW'(1);
      group_p_q <= LaneCountW'(p_q);
      region_words_q <= '0;
      decision_words_q <= '0;
      boundary_windows_q <= '0;
    end else if (state_q == SETUP_FINISH && int'(step_q) < LaneCountW) begin
      for (int unsigned g = 0; g < GroupSizes; g++) begin
        region_words_q[g] <= (region_words_q[g] << 1) +
            (group_p_q[LaneCountW-1] ? region_rows[g] : '0);
        decision_words_q[g] <= (decision_words_q[g] << 1) +
            (group_p_q[LaneCountW-1] ? decision_chunks[g] : '0);
      end
      boundary_windows_q <= (boundary_windows_q << 1) +
          (group_p_q[LaneCountW-1] ? KW'(setup_result.windows) : '0);
      group_p_q <= group_p_q << 1;
    end
  end

  // The boundary rule ceil(P·windows/G) <= BoundaryWords is compared as
  // P·windows <= BoundaryWords·G, which needs no rounding.
  always_comb begin
    for (int unsigned g = 0; g + 1 < GroupSizes; g++) begin
      group_fits[g] = ((NumSiso / Segments) << g) >= int'(setup_result.p) &&
          int'(region_words_q[g]) <= RegionCap && int'(region_words_q[g]) <= BankWords &&
          int'(boundary_windows_q) <= (BoundaryWords << (SegmentLog + g)) &&
          int'(decision_words_q[g]) <= DecisionWords;
    end

    group_pick = GroupLogW'(GroupSizes - 1);
    group_region_words = CbWordsW'(region_words_q[GroupSizes-1]);
    for (int g = int'(GroupSizes) - 2; g >= 0; g--) begin
      if (group_fits[g]) begin
        group_pick = GroupLogW'(g);
        group_region_words = CbWordsW'(region_words_q[g]);
      end
    end
  end

  // Fields known after the division
  always_ff @(posedge clk) begin
    if (state_q == SETUP_DIVIDE && phase_end) begin
      setup_result.p <= LaneCountW'(p_q);
      setup_result.m <= m_final;
      if (db_q) begin
        setup_result.windows <= WindowsW'(m_final >> 4);
        setup_result.last_window_r4 <= 5'(DbWindowSteps) + 5'(m_final[3:0]);
      end else begin
        setup_result.windows <= WindowsW'(m_final >> 5);
        setup_result.last_window_r4 <= 5'(WindowSteps / 2) + 5'(m_q[3:0]);
      end
      // Rate recovery starts its walk at k0, so we hand it over below Ncb. One
      // subtraction is enough because k0 stays below 2·Ncb for every valid Ncb.
      setup_result.k0 <= (k0_q >= setup_result.ncb) ? k0_q - setup_result.ncb : k0_q;
    end
    if (state_q == SETUP_FINISH && phase_end) begin
      setup_result.cb_words  <= group_region_words;
      setup_result.group_log <= group_pick;
    end
  end

endmodule
