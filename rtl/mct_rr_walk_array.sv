// One array of the walk's bank side.
//
// The lanes of an issued group land on the 32 banks of this array at s5, where
// the banks that a later pass adds to are read. At s6 the read data (or the
// first-pass initial value) gets the lane's LLR with saturation, and s7 holds the
// write port. Array 0 takes lanes in order, arrays 1 and 2 the even and odd lanes
// of the v1/v2 region.
module mct_rr_walk_array
  import mct_pkg::*;
  import mct_rr_pkg::*;
#(
    parameter int unsigned AxiDataW = 256,
    parameter int unsigned BufAddrW = 8,
    parameter int unsigned Array    = 0
) (
    input logic clk,
    input logic rst_n,

    input logic kill,

    // Issued group at s5
    input logic                                  s5_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The beat end matters to HARQ-out only
    input walk_tag_t                             s5_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [AxiDataW/8-1:0]            s5_group,
    input logic      [AxiDataW/8-1:0]            s5_consume,
    input logic      [AxiDataW/8-1:0][SoftW-1:0] s5_llr,
    input logic      [AxiDataW/8-1:0][SoftW-1:0] s5_init,

    // Group at s6
    input logic s6_valid,
    input logic s6_first,

    // Bank hits at s5
    output logic [SubblockCols-1:0] bank_wr,
    output logic [SubblockCols-1:0] bank_rd,

    // Banks of this array
    output logic [SubblockCols-1:0]               buf_rd_en,
    output logic [SubblockCols-1:0][BufAddrW-1:0] buf_rd_addr,
    input  logic [SubblockCols-1:0][   SoftW-1:0] buf_rd_data,
    output logic [SubblockCols-1:0]               buf_wr_en,
    output logic [SubblockCols-1:0][BufAddrW-1:0] buf_wr_addr,
    output logic [SubblockCols-1:0][   SoftW-1:0] buf_wr_data
);

  localparam int unsigned Lanes = AxiDataW / 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Banks = SubblockCols;
  localparam logic signed [SoftW:0] SoftHigh = (SoftW + 1)'(SoftMax);
  localparam logic signed [SoftW:0] SoftLow = -(SoftW + 1)'(SoftMax);

  logic [Banks-1:0] s6_wr_q;
  logic [Banks-1:0] s6_consume_q;
  logic [Banks-1:0][BufAddrW-1:0] s6_addr_q;
  logic [Banks-1:0][SoftW-1:0] s6_llr_q;
  logic [Banks-1:0][SoftW-1:0] s6_init_q;
  logic [Banks-1:0] s7_wr_q;
  logic [Banks-1:0][BufAddrW-1:0] s7_addr_q;
  logic [Banks-1:0][SoftW-1:0] s7_data_q;

  // Stage 5, lanes to banks
  logic [Banks-1:0] bank_consume;
  logic [Banks-1:0][BufAddrW-1:0] bank_addr;
  logic [Banks-1:0][SoftW-1:0] bank_llr;
  logic [Banks-1:0][SoftW-1:0] bank_init;
  logic [4:0] s5_a_low;
  logic [BufAddrW-1:0] s5_a_high;

  assign s5_a_low  = s5_tag.a_base[4:0];
  assign s5_a_high = BufAddrW'(s5_tag.a_base >> 5);

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      logic [4:0] entry;
      logic [LaneW-1:0] lane;
      logic hit;
      entry = 5'(bank) - s5_a_low;
      if (Array == 0) begin
        hit  = !s5_tag.region && (32'(entry) < Lanes);
        lane = LaneW'(entry);
      end else begin
        hit  = s5_tag.region && (32'(entry) < Lanes / 2);
        lane = LaneW'({entry, 1'b0} + 6'(Array - 1));
      end
      hit = hit && s5_group[lane];
      bank_addr[bank] = s5_a_high + BufAddrW'(5'(bank) < s5_a_low);
      bank_llr[bank] = s5_llr[lane];
      bank_init[bank] = s5_init[lane];
      bank_consume[bank] = hit && s5_consume[lane];
      case (s5_tag.mode)
        MODE_FIRST: begin
          bank_wr[bank] = hit;
          bank_rd[bank] = 1'b0;
        end
        MODE_MORE: begin
          bank_wr[bank] = hit && s5_consume[lane];
          bank_rd[bank] = hit && s5_consume[lane];
        end
        default: begin
          bank_wr[bank] = 1'b0;
          bank_rd[bank] = hit;
        end
      endcase
    end
  end

  assign buf_rd_en   = s5_valid ? bank_rd : '0;
  assign buf_rd_addr = bank_addr;

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      s6_wr_q <= bank_wr;
      s6_consume_q <= bank_consume;
      s6_addr_q <= bank_addr;
      s6_llr_q <= bank_llr;
      s6_init_q <= bank_init;
    end
  end

  // Stage 6, saturating add on the read data
  logic [Banks-1:0][SoftW-1:0] bank_new;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      logic signed [SoftW-1:0] base;
      logic signed [  SoftW:0] sum;
      base = s6_first ? s6_init_q[bank] : buf_rd_data[bank];
      sum  = (SoftW + 1)'(base) + (SoftW + 1)'($signed(s6_llr_q[bank]));
      if (!s6_consume_q[bank]) begin
        bank_new[bank] = base;
      end else if (sum > SoftHigh) begin
        bank_new[bank] = SoftW'(SoftHigh);
      end else if (sum < SoftLow) begin
        bank_new[bank] = SoftW'(SoftLow);
      end else begin
        bank_new[bank] = sum[SoftW-1:0];
      end
    end
  end

  // Stage 7, write port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_wr_q <= '0;
    end else begin
      s7_wr_q <= (s6_valid && !kill) ? s6_wr_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid) begin
      s7_addr_q <= s6_addr_q;
      s7_data_q <= bank_new;
    end
  end

  assign buf_wr_en   = s7_wr_q;
  assign buf_wr_addr = s7_addr_q;
  assign buf_wr_data = s7_data_q;

endmodule
