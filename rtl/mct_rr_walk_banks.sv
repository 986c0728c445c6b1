// Bank side of the rate recovery walk.
//
// Issued groups arrive in lane order with their LLR and initial values. We map
// the lanes onto the banks of the three arrays, read the buffer where a later
// pass adds to it, and write the saturated sums back one stage later. HARQ-out
// beats are rebuilt from the same lanes and queued for the writer.
module mct_rr_walk_banks
  import mct_pkg::*;
  import mct_rr_pkg::*;
#(
    parameter int unsigned AxiDataW  = 256,
    parameter int unsigned BufAddrW  = 8,
    parameter int unsigned HoutDepth = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic cfg_hout_stream,
    input  logic flush,
    input  logic kill,
    output logic busy,

    // Issued groups
    input logic                                  issue_valid,
    input walk_tag_t                             issue_tag,
    input logic      [AxiDataW/8-1:0]            issue_group,
    input logic      [AxiDataW/8-1:0]            issue_consume,
    input logic      [AxiDataW/8-1:0][SoftW-1:0] issue_llr,
    input logic      [AxiDataW/8-1:0][SoftW-1:0] issue_init,

    // HARQ-out beats
    output logic                hout_valid,
    input  logic                hout_ready,
    output logic [AxiDataW-1:0] hout_data,

    // Rate-recovery buffer
    output logic [2:0][SubblockCols-1:0]               buf_rd_en,
    output logic [2:0][SubblockCols-1:0][BufAddrW-1:0] buf_rd_addr,
    input  logic [2:0][SubblockCols-1:0][   SoftW-1:0] buf_rd_data,
    output logic [2:0][SubblockCols-1:0]               buf_wr_en,
    output logic [2:0][SubblockCols-1:0][BufAddrW-1:0] buf_wr_addr,
    output logic [2:0][SubblockCols-1:0][   SoftW-1:0] buf_wr_data
);

  localparam int unsigned Lanes = AxiDataW / 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Banks = SubblockCols;
  localparam int unsigned Arrays = 3;
  localparam logic signed [SoftW:0] SoftHigh = (SoftW + 1)'(SoftMax);
  localparam logic signed [SoftW:0] SoftLow = -(SoftW + 1)'(SoftMax);

  logic s5_valid_q;
  walk_tag_t s5_tag_q;
  logic [Lanes-1:0] s5_group_q;
  logic [Lanes-1:0] s5_consume_q;
  logic [Lanes-1:0][SoftW-1:0] s5_llr_q;
  logic [Lanes-1:0][SoftW-1:0] s5_init_q;
  logic s6_valid_q;
  walk_tag_t s6_tag_q;
  logic [Lanes-1:0] s6_group_q;
  logic [Lanes-1:0][SoftW-1:0] s6_lane_q;
  logic [Arrays-1:0][Banks-1:0] s6_wr_q;
  logic [Arrays-1:0][Banks-1:0] s6_consume_q;
  logic [Arrays-1:0][Banks-1:0][BufAddrW-1:0] s6_addr_q;
  logic [Arrays-1:0][Banks-1:0][SoftW-1:0] s6_llr_q;
  logic [Arrays-1:0][Banks-1:0][SoftW-1:0] s6_init_q;
  logic s7_valid_q;
  logic [Arrays-1:0][Banks-1:0] s7_wr_q;
  logic [Arrays-1:0][Banks-1:0][BufAddrW-1:0] s7_addr_q;
  logic [Arrays-1:0][Banks-1:0][SoftW-1:0] s7_data_q;

  // HARQ-out assembly
  logic [Lanes-1:0][SoftW-1:0] hout_beat_q;
  logic [Lanes-1:0][SoftW-1:0] hout_merged;
  logic hout_push;
  logic hout_pop;
  logic hout_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credits of the walk keep the HARQ-out FIFO from filling
  logic hout_full;
  logic [$clog2(HoutDepth+1)-1:0] hout_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = s5_valid_q || s6_valid_q || s7_valid_q;

  // Issued group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      s5_tag_q <= issue_tag;
      s5_group_q <= issue_group;
      s5_consume_q <= issue_consume;
      s5_llr_q <= issue_llr;
      s5_init_q <= issue_init;
    end
  end

  // Stage 5, lanes to banks, buffer read
  logic [Arrays-1:0][Banks-1:0] bank_wr;
  logic [Arrays-1:0][Banks-1:0] bank_rd;
  logic [Arrays-1:0][Banks-1:0] bank_consume;
  logic [Arrays-1:0][Banks-1:0][BufAddrW-1:0] bank_addr;
  logic [Arrays-1:0][Banks-1:0][SoftW-1:0] bank_llr;
  logic [Arrays-1:0][Banks-1:0][SoftW-1:0] bank_init;
  logic [4:0] s5_a_low;
  logic [BufAddrW-1:0] s5_a_high;

  assign s5_a_low  = s5_tag_q.a_base[4:0];
  assign s5_a_high = BufAddrW'(s5_tag_q.a_base >> 5);

  always_comb begin
    for (int array = 0; array < Arrays; array++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        logic [4:0] entry;
        logic [LaneW-1:0] lane;
        logic hit;
        entry = 5'(bank) - s5_a_low;
        if (array == 0) begin
          hit  = !s5_tag_q.region && (32'(entry) < Lanes);
          lane = LaneW'(entry);
        end else begin
          hit  = s5_tag_q.region && (32'(entry) < Lanes / 2);
          lane = LaneW'({entry, 1'b0} + 6'(array - 1));
        end
        hit = hit && s5_group_q[lane];
        bank_addr[array][bank] = s5_a_high + BufAddrW'(5'(bank) < s5_a_low);
        bank_llr[array][bank] = s5_llr_q[lane];
        bank_init[array][bank] = s5_init_q[lane];
        bank_consume[array][bank] = hit && s5_consume_q[lane];
        case (s5_tag_q.mode)
          MODE_FIRST: begin
            bank_wr[array][bank] = hit;
            bank_rd[array][bank] = 1'b0;
          end
          MODE_MORE: begin
            bank_wr[array][bank] = hit && s5_consume_q[lane];
            bank_rd[array][bank] = hit && s5_consume_q[lane];
          end
          default: begin
            bank_wr[array][bank] = 1'b0;
            bank_rd[array][bank] = hit;
          end
        endcase
      end
    end
  end

  assign buf_rd_en   = s5_valid_q ? bank_rd : '0;
  assign buf_rd_addr = bank_addr;

  // First-pass values in lane order, for HARQ-out
  logic [Lanes-1:0][SoftW-1:0] lane_new;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [SoftW-1:0] base;
      logic signed [  SoftW:0] sum;
      base = s5_init_q[lane];
      sum  = (SoftW + 1)'(base) + (SoftW + 1)'($signed(s5_llr_q[lane]));
      if (!s5_consume_q[lane]) begin
        lane_new[lane] = base;
      end else if (sum > SoftHigh) begin
        lane_new[lane] = SoftW'(SoftHigh);
      end else if (sum < SoftLow) begin
        lane_new[lane] = SoftW'(SoftLow);
      end else begin
        lane_new[lane] = sum[SoftW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q && !kill;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid_q) begin
      s6_tag_q <= s5_tag_q;
      s6_group_q <= s5_group_q;
      s6_lane_q <= lane_new;
      s6_wr_q <= bank_wr;
      s6_consume_q <= bank_consume;
      s6_addr_q <= bank_addr;
      s6_llr_q <= bank_llr;
      s6_init_q <= bank_init;
    end
  end

  // Stage 6, saturating add on the read data
  logic [Arrays-1:0][Banks-1:0][SoftW-1:0] bank_new;

  always_comb begin
    for (int array = 0; array < Arrays; array++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        logic signed [SoftW-1:0] base;
        logic signed [  SoftW:0] sum;
        base = (s6_tag_q.mode == MODE_FIRST) ? s6_init_q[array][bank] : buf_rd_data[array][bank];
        sum  = (SoftW + 1)'(base) + (SoftW + 1)'($signed(s6_llr_q[array][bank]));
        if (!s6_consume_q[array][bank]) begin
          bank_new[array][bank] = base;
        end else if (sum > SoftHigh) begin
          bank_new[array][bank] = SoftW'(SoftHigh);
        end else if (sum < SoftLow) begin
          bank_new[array][bank] = SoftW'(SoftLow);
        end else begin
          bank_new[array][bank] = sum[SoftW-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid_q <= 1'b0;
      s7_wr_q    <= '0;
    end else begin
      s7_valid_q <= s6_valid_q && !kill;
      s7_wr_q    <= (s6_valid_q && !kill) ? s6_wr_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid_q) begin
      s7_addr_q <= s6_addr_q;
      s7_data_q <= bank_new;
    end
  end

  assign buf_wr_en   = s7_wr_q;
  assign buf_wr_addr = s7_addr_q;
  assign buf_wr_data = s7_data_q;

  // HARQ-out: banks back to lanes, beats into the FIFO
  logic [4:0] s6_a_low;
  logic hout_group;

  assign s6_a_low = s6_tag_q.a_base[4:0];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [4:0] bank;
      if (s6_tag_q.region) begin
        bank = s6_a_low + 5'(lane >> 1);
        hout_merged[lane] = buf_rd_data[1+(lane%2)][bank];
      end else begin
        bank = s6_a_low + 5'(lane);
        hout_merged[lane] = buf_rd_data[0][bank];
      end
      if (s6_tag_q.mode == MODE_FIRST) begin
        hout_merged[lane] = s6_lane_q[lane];
      end
      if (!s6_group_q[lane]) begin
        hout_merged[lane] = hout_beat_q[lane];
      end
    end
  end

  assign hout_group = (s6_tag_q.mode == MODE_HOUT) ||
      ((s6_tag_q.mode == MODE_FIRST) && cfg_hout_stream);
  assign hout_push = s6_valid_q && !kill && hout_group && s6_tag_q.beat_last;

  always_ff @(posedge clk) begin
    if (s6_valid_q && hout_group) begin
      hout_beat_q <= hout_merged;
    end
  end

  mct_fifo #(
      .Depth(HoutDepth),
      .Width(AxiDataW)
  ) u_hout_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (hout_push),
      .push_data(hout_merged),
      .pop      (hout_pop),
      .head_data(hout_data),
      .empty    (hout_empty),
      .full     (hout_full),
      .count    (hout_count)
  );

  assign hout_valid = !hout_empty;
  assign hout_pop   = hout_valid && hout_ready;

endmodule
