// Bank side of the rate recovery walk.
//
// Issued groups arrive in lane order with their LLR and initial values. Each of
// the three arrays maps the lanes onto its banks, reads the buffer where a later
// pass adds to it, and writes the saturated sums back one stage later. HARQ-out
// beats are rebuilt here from the same lanes and queued for the writer.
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
  logic s7_valid_q;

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

  // Arrays v0, v1 and v2
  /* verilator lint_off UNUSEDSIGNAL */
  // Bank hits are read by the bound checker only
  logic [Arrays-1:0][Banks-1:0] bank_wr;
  logic [Arrays-1:0][Banks-1:0] bank_rd;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar array = 0; array < Arrays; array++) begin : g_array
    mct_rr_walk_array #(
        .AxiDataW(AxiDataW),
        .BufAddrW(BufAddrW),
        .Array   (array)
    ) u_array (
        .clk        (clk),
        .rst_n      (rst_n),
        .kill       (kill),
        .s5_valid   (s5_valid_q),
        .s5_tag     (s5_tag_q),
        .s5_group   (s5_group_q),
        .s5_consume (s5_consume_q),
        .s5_llr     (s5_llr_q),
        .s5_init    (s5_init_q),
        .s6_valid   (s6_valid_q),
        .s6_first   (s6_tag_q.mode == MODE_FIRST),
        .bank_wr    (bank_wr[array]),
        .bank_rd    (bank_rd[array]),
        .buf_rd_en  (buf_rd_en[array]),
        .buf_rd_addr(buf_rd_addr[array]),
        .buf_rd_data(buf_rd_data[array]),
        .buf_wr_en  (buf_wr_en[array]),
        .buf_wr_addr(buf_wr_addr[array]),
        .buf_wr_data(buf_wr_data[array])
    );
  end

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
      s7_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q && !kill;
      s7_valid_q <= s6_valid_q && !kill;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid_q) begin
      s6_tag_q   <= s5_tag_q;
      s6_group_q <= s5_group_q;
      s6_lane_q  <= lane_new;
    end
  end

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
