// Validation of one fetched descriptor at a time.
// Every rule except the QPP rule is decided in the cycle the descriptor is
// taken. The QPP rule runs iteratively: a binary GCD for gcd(f1, K) = 1 and
// four modular squarings for f2^16 mod K = 0, which holds exactly when every
// prime factor of K divides f2 (no prime appears more than 12 times in K).
// A duo-binary descriptor shares the GCD for gcd(P0, N/4) = 1, and counts its
// kept Y and W couples by a bit-serial division of N by each period.
module mct_desc_ctx_check
  import mct_pkg::*;
  import mct_desc_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 fetched_valid,
    output logic                 fetched_ready,
    input  logic  [QueueIdW-1:0] fetched_queue,
    input  desc_t                fetched_desc,
    input  logic                 fetched_error,

    output logic                     head_load_valid,
    output logic      [QueueIdW-1:0] head_load_queue,
    output ctx_desc_t                head_load_desc,

    output logic                       check_done_valid,
    output logic        [QueueIdW-1:0] check_done_queue,
    output head_class_e                check_done_class,
    output logic                       check_done_fetch_error,
    output logic        [         7:0] check_done_reason,
    output ctx_db_t                    check_done_db
);

  localparam int unsigned Squarings = 4;
  localparam int unsigned WideW = KW + 2;
  localparam int unsigned CountSteps = DbNW;
  localparam int unsigned CountStepW = $clog2(CountSteps + 1);
  localparam int unsigned PopW = $clog2(DbPeriodMax + 1);

  // N mod 7 from the octal digits of N, because 8 = 1 mod 7
  function automatic logic [2:0] mod7(logic [KW-1:0] value);
    logic [4:0] digits;
    logic [3:0] folded;
    logic [3:0] once_more;
    logic [2:0] last;
    digits = 5'(value[2:0]) + 5'(value[5:3]) + 5'(value[8:6]) + 5'(value[11:9]) + 5'(value[12]);
    folded = 4'(digits[2:0]) + 4'(digits[4:3]);
    once_more = 4'(folded[2:0]) + 4'(folded[3]);
    last = once_more[2:0] + 3'(once_more[3]);
    return (last == 3'd7) ? 3'd0 : last;
  endfunction

  function automatic logic [PopW-1:0] ones(logic [DbPeriodMax-1:0] bits);
    logic [PopW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < DbPeriodMax; i++) count += PopW'(bits[i]);
    return count;
  endfunction

  typedef enum logic {
    CHECK_IDLE,
    CHECK_RUN
  } check_state_e;

  check_state_e state_q;
  logic         take;
  logic         is_db;

  assign is_db = (fetched_desc.code == CODE_DB);

  assign fetched_ready = (state_q == CHECK_IDLE);
  assign take = fetched_valid && fetched_ready;

  assign head_load_valid = take;
  assign head_load_queue = fetched_queue;

  always_comb begin
    head_load_desc = '0;
    if (!fetched_error) begin
      head_load_desc.code = is_db ? CODE_DB : CODE_LTE;
      head_load_desc.y_pattern = fetched_desc.y_pattern;
      head_load_desc.w_pattern = fetched_desc.w_pattern;
      head_load_desc.y_period = fetched_desc.y_period;
      head_load_desc.w_period = fetched_desc.w_period;
      head_load_desc.encode = (fetched_desc.op == OP_ENCODE);
      head_load_desc.algo = fetched_desc.algo;
      head_load_desc.crc = fetched_desc.crc;
      head_load_desc.stop = fetched_desc.stop;
      head_load_desc.harq = fetched_desc.harq;
      head_load_desc.rv = fetched_desc.rv;
      head_load_desc.tag = fetched_desc.tag;
      head_load_desc.k = fetched_desc.k;
      head_load_desc.filler = fetched_desc.filler;
      head_load_desc.f1 = fetched_desc.f1;
      head_load_desc.f2 = fetched_desc.f2;
      head_load_desc.e = fetched_desc.e;
      head_load_desc.ncb = fetched_desc.ncb;
      head_load_desc.scale = fetched_desc.scale;
      head_load_desc.it_min = fetched_desc.it_min;
      head_load_desc.it_max = fetched_desc.it_max;
      head_load_desc.in_addr = fetched_desc.in_addr[AddrW-1:0];
      head_load_desc.harq_in_addr = fetched_desc.harq_in_addr[AddrW-1:0];
      head_load_desc.harq_out_addr = fetched_desc.harq_out_addr[AddrW-1:0];
      head_load_desc.out_addr = fetched_desc.out_addr[AddrW-1:0];
    end
  end

  // Rules decided at once
  logic                 is_encode;
  logic        [  15:0] kw;
  logic                 reserved_clear;
  logic                 db_reserved_clear;
  logic                 aligned;
  cpl_reason_e          early_reason;
  cpl_reason_e          late_reason;

  logic        [KW-1:0] k;
  logic        [KW-1:0] f1;
  logic        [KW-1:0] f2;

  assign k = fetched_desc.k;
  assign f1 = fetched_desc.f1;
  assign f2 = fetched_desc.f2;
  assign is_encode = (fetched_desc.op == OP_ENCODE);
  assign kw = 16'(((17'(k) + 17'd35) >> 5) * 17'd96);

  always_comb begin
    logic fields_clear;
    logic addresses_clear;
    logic lte_words_clear;
    fields_clear = (fetched_desc.rsvd0 == '0) && (fetched_desc.rsvd1a == '0) &&
        (fetched_desc.rsvd1b == '0) && (fetched_desc.rsvd2a == '0) &&
        (fetched_desc.rsvd2b == '0) && (fetched_desc.rsvd3 == '0) &&
        (fetched_desc.rsvd4a == 1'b0) && (fetched_desc.rsvd4b == '0) &&
        (fetched_desc.rsvd5a == '0) && (fetched_desc.rsvd5b == '0) &&
        (fetched_desc.rsvd15 == '0) && (fetched_desc.crc != CRC_RSVD) &&
        (fetched_desc.harq != HARQ_RSVD);
    addresses_clear = (fetched_desc.in_addr[63:AddrW] == '0) &&
        (fetched_desc.harq_in_addr[63:AddrW] == '0) &&
        (fetched_desc.harq_out_addr[63:AddrW] == '0) &&
        (fetched_desc.out_addr[63:AddrW] == '0);
    lte_words_clear = (fetched_desc.code == CODE_LTE) && (fetched_desc.p2 == '0) &&
        (fetched_desc.p3 == '0) && (fetched_desc.y_pattern == '0) &&
        (fetched_desc.w_pattern == '0) && (fetched_desc.y_period == '0) &&
        (fetched_desc.w_period == '0);
    db_reserved_clear = fields_clear && addresses_clear;
    reserved_clear = fields_clear && addresses_clear && lte_words_clear;

    aligned = (fetched_desc.in_addr[5:0] == '0) && (fetched_desc.out_addr[5:0] == '0);
    if (!is_encode && !is_db) begin
      if (fetched_desc.harq == HARQ_COMBINE && fetched_desc.harq_in_addr[5:0] != '0) begin
        aligned = 1'b0;
      end
      if (fetched_desc.harq != HARQ_NONE && fetched_desc.harq_out_addr[5:0] != '0) begin
        aligned = 1'b0;
      end
    end
  end

  // Duo-binary rules decided at once
  logic        [   2:0] n_mod7;
  logic        [KW-1:0] p2;
  logic        [KW-1:0] p3;
  logic                 classes_distinct;
  logic                 pattern_clear;
  cpl_reason_e          db_early_reason;
  cpl_reason_e          db_late_reason;

  assign n_mod7 = mod7(k);
  assign p2 = fetched_desc.p2;
  assign p3 = fetched_desc.p3;

  // Class values (P0·c + Q(c) + 1) mod 4, where N/2 mod 4 is k[2:1]
  always_comb begin
    logic [3:0][1:0] class_value;
    class_value[0]   = 2'd1;
    class_value[1]   = f1[1:0] + k[2:1] + f2[1:0] + 2'd1;
    class_value[2]   = {f1[0], 1'b0} + p2[1:0] + 2'd1;
    class_value[3]   = 2'(3 * f1[1:0]) + k[2:1] + p3[1:0] + 2'd1;
    classes_distinct = 1'b1;
    for (int unsigned a = 0; a < 4; a++) begin
      for (int unsigned b = a + 1; b < 4; b++) begin
        if (class_value[a] == class_value[b]) classes_distinct = 1'b0;
      end
    end
  end

  // Pattern bits at or above the period
  always_comb begin
    logic [DbPeriodMax-1:0] y_above;
    logic [DbPeriodMax-1:0] w_above;
    y_above = ({DbPeriodMax{1'b1}} << fetched_desc.y_period) << 1;
    w_above = ({DbPeriodMax{1'b1}} << fetched_desc.w_period) << 1;
    pattern_clear = ((fetched_desc.y_pattern & y_above) == '0) &&
        ((fetched_desc.w_pattern & w_above) == '0);
  end

  always_comb begin
    db_early_reason = RSN_NONE;
    if (k[1:0] != '0 || k < KW'(DbNMin) || k > KW'(DbNMax) || n_mod7 == '0) begin
      db_early_reason = RSN_DB_N;
    end else if (f1 >= k || f2 >= k || p2 >= k || p3 >= k) begin
      db_early_reason = RSN_DB_P_RANGE;
    end
  end

  always_comb begin
    db_late_reason = RSN_NONE;
    if (!db_reserved_clear) begin
      db_late_reason = RSN_RESERVED;
    end else if ((!is_encode && fetched_desc.harq != HARQ_NONE) || fetched_desc.rv != '0 ||
                 fetched_desc.filler != '0 || fetched_desc.ncb != '0) begin
      db_late_reason = RSN_DB_MODE;
    end else if (!is_encode &&
                 (fetched_desc.it_max == '0 || fetched_desc.it_max < fetched_desc.it_min)) begin
      db_late_reason = RSN_ITER;
    end else if (!is_encode && fetched_desc.scale > ScaleW'(ScaleOne)) begin
      db_late_reason = RSN_SCALE;
    end else if (!aligned) begin
      db_late_reason = RSN_ALIGN;
    end
  end

  always_comb begin
    early_reason = RSN_NONE;
    if (fetched_desc.op != OP_DECODE && fetched_desc.op != OP_ENCODE) begin
      early_reason = RSN_OP;
    end else if (is_db) begin
      early_reason = db_early_reason;
    end else if (k[2:0] != '0 || k < KW'(KMin) || k > KW'(KMax)) begin
      early_reason = RSN_K_RANGE;
    end else if (!f1[0]) begin
      early_reason = RSN_F1_EVEN;
    end else if (f2[0]) begin
      early_reason = RSN_F2_ODD;
    end else if (f1 >= k || f2 >= k) begin
      early_reason = RSN_F_RANGE;
    end
  end

  always_comb begin
    late_reason = RSN_NONE;
    if (is_db) begin
      late_reason = db_late_reason;
    end else if (fetched_desc.e < EW'(k)) begin
      late_reason = RSN_E_BELOW_K;
    end else if (!reserved_clear) begin
      late_reason = RSN_RESERVED;
    end else if (fetched_desc.filler >= k) begin
      late_reason = RSN_FILLER;
    end else if (fetched_desc.ncb != '0 &&
                 (fetched_desc.ncb < NcbW'(k) || 16'(fetched_desc.ncb) > kw)) begin
      late_reason = RSN_NCB;
    end else if (!is_encode &&
                 (fetched_desc.it_max == '0 || fetched_desc.it_max < fetched_desc.it_min)) begin
      late_reason = RSN_ITER;
    end else if (!is_encode && fetched_desc.scale > ScaleW'(ScaleOne)) begin
      late_reason = RSN_SCALE;
    end else if (!aligned) begin
      late_reason = RSN_ALIGN;
    end
  end

  // Verdict registers
  logic        [QueueIdW-1:0] queue_q;
  logic                       fetch_error_q;
  logic                       encode_q;
  cpl_reason_e                early_q;
  cpl_reason_e                late_q;
  logic                       db_q;
  logic                       classes_distinct_q;
  logic                       pattern_clear_q;
  logic        [      EW-1:0] e_q;

  always_ff @(posedge clk) begin
    if (take) begin
      queue_q <= fetched_queue;
      fetch_error_q <= fetched_error;
      encode_q <= is_encode;
      early_q <= early_reason;
      late_q <= late_reason;
      db_q <= is_db;
      classes_distinct_q <= classes_distinct;
      pattern_clear_q <= pattern_clear;
      e_q <= fetched_desc.e;
    end
  end

  // Binary GCD of f1 and K, or of P0 and N/4. The loop strips factors of 2 from either
  // side on its own, which is only right while one side is odd, so it stops with a common
  // factor as soon as both are even. Neither that nor P0 = 0 can happen for an LTE job,
  // whose f1 is odd.
  logic [KW-1:0] gcd_a_q;
  logic [KW-1:0] gcd_b_q;
  logic          gcd_done_q;
  logic          gcd_one_q;

  always_ff @(posedge clk) begin
    if (take) begin
      gcd_a_q <= f1;
      gcd_b_q <= is_db ? k >> 2 : k;
      gcd_done_q <= 1'b0;
      gcd_one_q <= 1'b0;
    end else if (state_q == CHECK_RUN && !gcd_done_q) begin
      if (gcd_a_q == gcd_b_q || gcd_a_q == KW'(1) || gcd_b_q == KW'(1) ||
          gcd_a_q == '0 || (!gcd_a_q[0] && !gcd_b_q[0])) begin
        gcd_done_q <= 1'b1;
        gcd_one_q  <= (gcd_a_q == KW'(1)) || (gcd_b_q == KW'(1));
      end else if (!gcd_a_q[0]) begin
        gcd_a_q <= gcd_a_q >> 1;
      end else if (!gcd_b_q[0]) begin
        gcd_b_q <= gcd_b_q >> 1;
      end else if (gcd_a_q > gcd_b_q) begin
        gcd_a_q <= gcd_a_q - gcd_b_q;
      end else begin
        gcd_b_q <= gcd_b_q - gcd_a_q;
      end
    end
  end

  // Repeated squaring of f2 modulo K, multiplier bits taken MSB first
  logic [KW-1:0] modulus_q;
  logic [KW-1:0] power_q;
  logic [KW-1:0] power_bits_q;
  logic [KW-1:0] power_acc_q;
  logic [$clog2(KW)-1:0] power_bit_q;
  logic [$clog2(Squarings)-1:0] power_round_q;
  logic power_done_q;
  logic [KW-1:0] power_acc_next;

  always_comb begin
    logic [WideW-1:0] sum;
    logic [WideW-1:0] minus_one;
    logic [WideW-1:0] minus_two;
    sum = (WideW'(power_acc_q) << 1) + (power_bits_q[KW-1] ? WideW'(power_q) : '0);
    minus_one = sum - WideW'(modulus_q);
    minus_two = sum - (WideW'(modulus_q) << 1);
    if (!minus_two[WideW-1]) begin
      power_acc_next = minus_two[KW-1:0];
    end else if (!minus_one[WideW-1]) begin
      power_acc_next = minus_one[KW-1:0];
    end else begin
      power_acc_next = sum[KW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      modulus_q <= k;
      power_q <= f2;
      power_bits_q <= f2;
      power_acc_q <= '0;
      power_bit_q <= '0;
      power_round_q <= '0;
      power_done_q <= (f2 == '0);
    end else if (state_q == CHECK_RUN && !power_done_q) begin
      if (int'(power_bit_q) == KW - 1) begin
        power_q <= power_acc_next;
        power_bits_q <= power_acc_next;
        power_acc_q <= '0;
        power_bit_q <= '0;
        power_round_q <= power_round_q + 1'b1;
        power_done_q <= (int'(power_round_q) == Squarings - 1) || (power_acc_next == '0);
      end else begin
        power_acc_q  <= power_acc_next;
        power_bits_q <= power_bits_q << 1;
        power_bit_q  <= power_bit_q + 1'b1;
      end
    end
  end

  // Kept Y and W couples: N = q·period + r gives q·ones(pattern) plus the ones below bit r.
  // The quotient bits come MSB first, so the sum doubles and adds ones(pattern) on every
  // quotient bit that is set.
  logic [CountStepW-1:0]                  count_step_q;
  logic                                   count_done_q;
  logic [      DbNW-1:0]                  count_bits_q;
  logic [           1:0][DbPeriodMax-1:0] count_pattern_q;
  logic [           1:0][    DbPeriodW:0] count_period_q;
  logic [           1:0][    DbPeriodW:0] count_rest_q;
  logic [           1:0][       DbNW-1:0] count_kept_q;
  logic [           1:0][       DbNW-1:0] pattern_ones;
  logic [           1:0][       DbNW-1:0] rest_ones;

  always_comb begin
    for (int unsigned parity = 0; parity < 2; parity++) begin
      logic [DbPeriodMax-1:0] below_rest;
      below_rest = ~({DbPeriodMax{1'b1}} << count_rest_q[parity]);
      pattern_ones[parity] = DbNW'(ones(count_pattern_q[parity]));
      rest_ones[parity] = DbNW'(ones(count_pattern_q[parity] & below_rest));
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      count_step_q <= '0;
      count_done_q <= 1'b0;
      count_bits_q <= k[DbNW-1:0];
      count_pattern_q <= {fetched_desc.w_pattern, fetched_desc.y_pattern};
      count_period_q[0] <= (DbPeriodW + 1)'(fetched_desc.y_period) + 1'b1;
      count_period_q[1] <= (DbPeriodW + 1)'(fetched_desc.w_period) + 1'b1;
      count_rest_q <= '0;
      count_kept_q <= '0;
    end else if (state_q == CHECK_RUN && !count_done_q) begin
      count_step_q <= count_step_q + 1'b1;
      count_bits_q <= count_bits_q << 1;
      for (int unsigned parity = 0; parity < 2; parity++) begin
        logic [DbPeriodW+1:0] trial;
        trial = {count_rest_q[parity], count_bits_q[DbNW-1]};
        if (int'(count_step_q) == CountSteps) begin
          count_kept_q[parity] <= count_kept_q[parity] + rest_ones[parity];
        end else if (trial >= (DbPeriodW + 2)'(count_period_q[parity])) begin
          count_rest_q[parity] <= (DbPeriodW + 1)'(trial - count_period_q[parity]);
          count_kept_q[parity] <= (count_kept_q[parity] << 1) + pattern_ones[parity];
        end else begin
          count_rest_q[parity] <= (DbPeriodW + 1)'(trial);
          count_kept_q[parity] <= count_kept_q[parity] << 1;
        end
      end
      if (int'(count_step_q) == CountSteps) count_done_q <= 1'b1;
    end
  end

  // ARP increments d(c) = (P0 + Q(c + 1) - Q(c)) mod N, with Q(c) mod N formed first
  logic [DbNW-1:0] arp_n_q;
  logic [3:0][DbNW-1:0] arp_p_q;
  logic [3:0][DbNW-1:0] arp_offset_q;
  logic [3:0][DbNW-1:0] arp_increment_q;
  logic [2:0] n_mod7_q;

  always_ff @(posedge clk) begin
    if (take) begin
      arp_n_q  <= k[DbNW-1:0];
      arp_p_q  <= {p3[DbNW-1:0], p2[DbNW-1:0], f2[DbNW-1:0], f1[DbNW-1:0]};
      n_mod7_q <= n_mod7;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CHECK_RUN && count_step_q == '0) begin
      for (int unsigned c = 0; c < 4; c++) begin
        logic [DbNW:0] offset;
        offset = (c % 2 == 1) ? (DbNW + 1)'(arp_n_q >> 1) + (DbNW + 1)'(arp_p_q[c]) :
            (c == 2) ? (DbNW + 1)'(arp_p_q[c]) : '0;
        arp_offset_q[c] <= (offset >= (DbNW + 1)'(arp_n_q)) ?
            DbNW'(offset - (DbNW + 1)'(arp_n_q)) : DbNW'(offset);
      end
    end
    if (state_q == CHECK_RUN && count_step_q == CountStepW'(1)) begin
      for (int unsigned c = 0; c < 4; c++) begin
        logic signed [DbNW+2:0] step;
        step = (DbNW + 3)'(arp_p_q[0]) + (DbNW + 3)'(arp_offset_q[(c+1)%4]) -
            (DbNW + 3)'(arp_offset_q[c]);
        if (step < 0) begin
          step = step + (DbNW + 3)'(arp_n_q);
        end else if (step >= (DbNW + 3)'(arp_n_q)) begin
          step = step - (DbNW + 3)'(arp_n_q);
        end
        arp_increment_q[c] <= DbNW'(step);
      end
    end
  end

  // Sequence
  logic        finish;
  logic        iterations_done;
  logic        e_matches;
  cpl_reason_e final_reason;
  head_class_e final_class;

  assign iterations_done = db_q ? (gcd_done_q && count_done_q) : (gcd_done_q && power_done_q);
  assign e_matches = (e_q == (EW'(arp_n_q) + EW'(count_kept_q[0]) + EW'(count_kept_q[1])) << 1);
  assign finish = (state_q == CHECK_RUN) &&
      (fetch_error_q || early_q != RSN_NONE || iterations_done);

  always_comb begin
    if (early_q != RSN_NONE) begin
      final_reason = early_q;
    end else if (db_q) begin
      if (!gcd_one_q || !classes_distinct_q) begin
        final_reason = RSN_ARP_NOT_PERM;
      end else if (!pattern_clear_q) begin
        final_reason = RSN_DB_PATTERN;
      end else if (!e_matches) begin
        final_reason = RSN_DB_E;
      end else begin
        final_reason = late_q;
      end
    end else if (!gcd_one_q || power_q != '0) begin
      final_reason = RSN_QPP_NOT_PERM;
    end else begin
      final_reason = late_q;
    end
    if (fetch_error_q || final_reason != RSN_NONE) begin
      final_class = HEAD_ERROR;
    end else if (encode_q) begin
      final_class = HEAD_ENCODE;
    end else begin
      final_class = HEAD_DECODE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CHECK_IDLE;
      check_done_valid <= 1'b0;
    end else begin
      check_done_valid <= finish;
      if (take) begin
        state_q <= CHECK_RUN;
      end else if (finish) begin
        state_q <= CHECK_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      check_done_queue <= queue_q;
      check_done_class <= final_class;
      check_done_fetch_error <= fetch_error_q;
      check_done_reason <= fetch_error_q ? RSN_NONE : final_reason;
      check_done_db <= '0;
      if (db_q) begin
        check_done_db <= '{
            n_mod7: n_mod7_q,
            y_kept: count_kept_q[0],
            increment: arp_increment_q
        };
      end
    end
  end

endmodule
