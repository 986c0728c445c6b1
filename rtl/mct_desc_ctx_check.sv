// Validation of one fetched descriptor at a time.
// Every rule except the QPP rule is decided in the cycle the descriptor is
// taken. The QPP rule runs iteratively: a binary GCD for gcd(f1, K) = 1 and
// four modular squarings for f2^16 mod K = 0, which holds exactly when every
// prime factor of K divides f2 (no prime appears more than 12 times in K).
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
    output logic        [         7:0] check_done_reason
);

  localparam int unsigned Squarings = 4;
  localparam int unsigned WideW = KW + 2;

  typedef enum logic {
    CHECK_IDLE,
    CHECK_RUN
  } check_state_e;

  check_state_e state_q;
  logic         take;

  assign fetched_ready = (state_q == CHECK_IDLE);
  assign take = fetched_valid && fetched_ready;

  assign head_load_valid = take;
  assign head_load_queue = fetched_queue;

  always_comb begin
    head_load_desc = '0;
    if (!fetched_error) begin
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
    fields_clear = (fetched_desc.rsvd0 == '0) && (fetched_desc.rsvd1a == '0) &&
        (fetched_desc.rsvd1b == '0) && (fetched_desc.rsvd2a == '0) &&
        (fetched_desc.rsvd2b == '0) && (fetched_desc.rsvd3 == '0) &&
        (fetched_desc.rsvd4a == 1'b0) && (fetched_desc.rsvd4b == '0) &&
        (fetched_desc.word5 == '0) && (fetched_desc.word14 == '0) &&
        (fetched_desc.word15 == '0) && (fetched_desc.crc != CRC_RSVD) &&
        (fetched_desc.harq != HARQ_RSVD);
    addresses_clear = (fetched_desc.in_addr[63:AddrW] == '0) &&
        (fetched_desc.harq_in_addr[63:AddrW] == '0) &&
        (fetched_desc.harq_out_addr[63:AddrW] == '0) &&
        (fetched_desc.out_addr[63:AddrW] == '0);
    reserved_clear = fields_clear && addresses_clear;

    aligned = (fetched_desc.in_addr[5:0] == '0) && (fetched_desc.out_addr[5:0] == '0);
    if (!is_encode) begin
      if (fetched_desc.harq == HARQ_COMBINE && fetched_desc.harq_in_addr[5:0] != '0) begin
        aligned = 1'b0;
      end
      if (fetched_desc.harq != HARQ_NONE && fetched_desc.harq_out_addr[5:0] != '0) begin
        aligned = 1'b0;
      end
    end
  end

  always_comb begin
    early_reason = RSN_NONE;
    if (fetched_desc.op != OP_DECODE && fetched_desc.op != OP_ENCODE) begin
      early_reason = RSN_OP;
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
    if (fetched_desc.e < EW'(k)) begin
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

  always_ff @(posedge clk) begin
    if (take) begin
      queue_q <= fetched_queue;
      fetch_error_q <= fetched_error;
      encode_q <= is_encode;
      early_q <= early_reason;
      late_q <= late_reason;
    end
  end

  // Binary GCD of f1 and K
  logic [KW-1:0] gcd_a_q;
  logic [KW-1:0] gcd_b_q;
  logic          gcd_done_q;
  logic          gcd_one_q;

  always_ff @(posedge clk) begin
    if (take) begin
      gcd_a_q <= f1;
      gcd_b_q <= k;
      gcd_done_q <= 1'b0;
      gcd_one_q <= 1'b0;
    end else if (state_q == CHECK_RUN && !gcd_done_q) begin
      if (gcd_a_q == gcd_b_q || gcd_a_q == KW'(1) || gcd_b_q == KW'(1)) begin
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

  // Sequence
  logic        finish;
  cpl_reason_e final_reason;
  head_class_e final_class;

  assign finish = (state_q == CHECK_RUN) &&
      (fetch_error_q || early_q != RSN_NONE || (gcd_done_q && power_done_q));

  always_comb begin
    if (early_q != RSN_NONE) begin
      final_reason = early_q;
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
    end
  end

endmodule
