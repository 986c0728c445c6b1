// Hard-decision reader, 32 consecutive decisions per word in bit order
//
// We walk the chunks of each sub-block in order and funnel them into a 64-bit
// accumulator, so a word may span the end of one sub-block and the start of
// the next. A block on a group of G engines owns only the columns of its G
// banks, so its chunks hold 32·G/S decisions. The accumulator starts with pad
// zero bits, which is how the CRC pass aligns the end of the block to a word,
// and the last word may be partial. Every chunk of the selected buffer is also
// compared with the same chunk of the other buffer, and changed stays set from
// the first difference on.
module mct_iter_reader
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso    = SisoMax,
    localparam int unsigned ColumnRows = ChunkRows / NumSiso,
    localparam int unsigned WordW      = $clog2(hd_words(NumSiso))
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic [LaneCountW-1:0] cfg_p,
    input logic [KW-1:0] cfg_m,
    input logic [SegmentW-1:0] cfg_lead,
    input logic [GroupLogW-1:0] cfg_group_log,
    input logic [4:0] pad,
    input logic buffer,

    output logic rd_en,
    output logic [WordW-1:0] rd_word,
    input logic [1:0][1:0][NumSiso-1:0][ColumnRows-1:0] rd_data,

    output logic out_valid,
    input logic out_ready,
    output logic [ChunkBits-1:0] out_data,
    output logic out_last,
    output logic changed,
    output logic busy
);

  localparam int unsigned BankBits = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int unsigned Segments = pack_segments(NumSiso);
  localparam int unsigned SegmentEngines = NumSiso / Segments;
  localparam int unsigned SegmentBits = $clog2(SegmentEngines);
  localparam int unsigned GroupSizes = $clog2(Segments) + 1;
  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned AccW = 2 * ChunkBits;
  localparam int unsigned BitsW = $clog2(ChunkBits + 1);
  localparam int unsigned AccCountW = $clog2(AccW);

  // Chunk walk
  logic issuing_q;
  logic [LaneCountW-1:0] sub_q;
  logic [WordW-1:0] word_q;
  logic [KW-1:0] remain_q;
  logic [BitsW-1:0] chunk_size;
  logic [BitsW-1:0] chunk_bits;
  logic sub_end;
  logic block_end;
  logic [CountW-1:0] fifo_count;

  logic valid_s1;
  logic [BankBits-1:0] sub_s1;
  logic [BitsW-1:0] bits_s1;
  logic end_s1;

  assign chunk_size = BitsW'(ChunkBits / Segments) << cfg_group_log;
  assign sub_end = (remain_q <= KW'(chunk_size));
  assign block_end = sub_end && (sub_q == cfg_p - 1'b1);
  assign chunk_bits = sub_end ? BitsW'(remain_q) : chunk_size;
  assign rd_en = issuing_q && ((CountW + 1)'(fifo_count) + (CountW + 1)'(valid_s1) <=
                               (CountW + 1)'(Depth - 2));
  assign rd_word = word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      valid_s1  <= 1'b0;
    end else begin
      valid_s1 <= rd_en;
      if (start) begin
        issuing_q <= 1'b1;
      end else if (rd_en && block_end) begin
        issuing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      sub_q <= '0;
      word_q <= '0;
      remain_q <= cfg_m;
    end else if (rd_en) begin
      if (sub_end) begin
        sub_q <= sub_q + 1'b1;
        word_q <= WordW'(sub_q + 1'b1);
        remain_q <= cfg_m;
      end else begin
        word_q   <= word_q + WordW'(cfg_p);
        remain_q <= remain_q - KW'(chunk_size);
      end
    end
    if (rd_en) begin
      sub_s1  <= BankBits'(sub_q);
      bits_s1 <= chunk_bits;
      end_s1  <= block_end;
    end
  end

  // Columns back into bit order. Row r of a chunk of sub-block b sits in bank
  // B + (r + b) mod G of the group at column floor(r/G), for each group size.
  typedef logic [1:0][NumSiso-1:0][ColumnRows-1:0] store_word_t;

  function automatic logic [ChunkBits-1:0] bit_order(
      store_word_t word, logic [SegmentW-1:0] lead, logic [GroupLogW-1:0] group_log,
      logic [BankBits-1:0] sub, logic [BitsW-1:0] bits);
    logic [ChunkBits-1:0] result;
    logic [ BankBits-1:0] base;
    result = '0;
    base   = BankBits'(lead) << SegmentBits;
    for (int size = 0; size < GroupSizes; size++) begin
      int unsigned group;
      group = SegmentEngines << size;
      for (int bit_index = 0; bit_index < ChunkRows * 2 * group / NumSiso; bit_index++) begin
        int unsigned row;
        logic [BankBits-1:0] bank;
        row  = bit_index / 2;
        bank = base + ((BankBits'(row % group) + sub) & BankBits'(group - 1));
        if (int'(group_log) == size) begin
          result[bit_index] = (bit_index < int'(bits)) && word[bit_index%2][bank][row/group];
        end
      end
    end
    return result;
  endfunction

  logic [ChunkBits-1:0] chunk;
  logic [ChunkBits-1:0] chunk_diff;

  assign chunk = bit_order(rd_data[buffer], cfg_lead, cfg_group_log, sub_s1, bits_s1);
  assign chunk_diff = bit_order(rd_data[0] ^ rd_data[1], cfg_lead, cfg_group_log, sub_s1, bits_s1);

  // Stability compare. Bits past the end of a sub-block are masked because
  // they keep whatever an earlier block left in either buffer.
  logic changed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      changed_q <= 1'b0;
    end else if (start) begin
      changed_q <= 1'b0;
    end else if (valid_s1 && (chunk_diff != '0)) begin
      changed_q <= 1'b1;
    end
  end

  assign changed = changed_q;

  // Funnel
  logic [AccW-1:0] acc_q;
  logic [AccCountW-1:0] acc_count_q;
  logic flush_q;
  logic [AccW-1:0] acc_sum;
  logic [AccCountW:0] count_sum;
  logic push;
  logic push_last;
  logic [ChunkBits-1:0] push_data;
  logic fifo_empty;
  logic fifo_full;
  logic [ChunkBits:0] fifo_head;

  assign acc_sum   = acc_q | (AccW'(chunk) << acc_count_q);
  assign count_sum = (AccCountW + 1)'(acc_count_q) + (AccCountW + 1)'(bits_s1);

  always_comb begin
    push = 1'b0;
    push_last = 1'b0;
    push_data = acc_q[ChunkBits-1:0];
    if (flush_q) begin
      push = 1'b1;
      push_last = 1'b1;
    end else if (valid_s1 && count_sum >= (AccCountW + 1)'(ChunkBits)) begin
      push = 1'b1;
      push_last = end_s1 && (count_sum == (AccCountW + 1)'(ChunkBits));
      push_data = acc_sum[ChunkBits-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= valid_s1 && end_s1 && (count_sum != (AccCountW + 1)'(ChunkBits));
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      acc_q <= '0;
      acc_count_q <= AccCountW'(pad);
    end else if (valid_s1) begin
      if (count_sum >= (AccCountW + 1)'(ChunkBits)) begin
        acc_q <= acc_sum >> ChunkBits;
        acc_count_q <= AccCountW'(count_sum - (AccCountW + 1)'(ChunkBits));
      end else begin
        acc_q <= acc_sum;
        acc_count_q <= AccCountW'(count_sum);
      end
    end
  end

  mct_fifo #(
      .Width(ChunkBits + 1),
      .Depth(Depth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (push),
      .push_data({push_last, push_data}),
      .pop      (out_valid && out_ready),
      .head_data(fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign out_valid = !fifo_empty;
  assign out_last  = fifo_head[ChunkBits];
  assign out_data  = fifo_head[ChunkBits-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  // The read gate keeps the FIFO from filling, which the checker confirms
  logic unused_full;
  assign unused_full = fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = issuing_q || valid_s1 || flush_q || !fifo_empty;

endmodule
