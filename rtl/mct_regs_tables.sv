// Staged and live CRC polynomials and column permutation, and the engine fences
module mct_regs_tables
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso = 16
) (
    input logic clk,
    input logic rst_n,

    // Global page access: word address, and the write once accepted
    input  logic [ 5:0] word,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic        write,
    output logic        hit,
    output logic        error,
    output logic [31:0] read_data,

    output logic [        CrcW-1:0]      regs_ctx_crc_poly1,
    output logic [        CrcW-1:0]      regs_ctx_crc_poly2,
    output logic [SubblockCols-1:0][4:0] regs_ctx_colperm,
    output logic [     NumSiso-1:0]      regs_dec_fence_mask,
    input  logic [     NumSiso-1:0]      dec_regs_fence_ack
);

  localparam logic [5:0] WordCrcPoly1 = 6'h08;
  localparam logic [5:0] WordCrcPoly2 = 6'h09;
  localparam logic [5:0] WordApply = 6'h0A;
  localparam logic [5:0] WordLiveCrcPoly1 = 6'h18;
  localparam logic [5:0] WordLiveCrcPoly2 = 6'h19;
  localparam logic [5:0] WordFenceSet = 6'h28;
  localparam logic [5:0] WordFenceClear = 6'h29;
  localparam logic [5:0] WordFenceMask = 6'h2A;
  localparam logic [5:0] WordFenceAck = 6'h2B;

  // COLPERM0..7 at 0x040 and LIVE_COLPERM0..7 at 0x080, by their top word bits
  localparam logic [2:0] GroupColPerm = 3'h2;
  localparam logic [2:0] GroupLiveColPerm = 3'h4;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] mask;
    mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    return (old & ~mask) | (data & mask);
  endfunction

  logic [        CrcW-1:0]      crc_poly1_q;
  logic [        CrcW-1:0]      crc_poly2_q;
  logic [        CrcW-1:0]      live_crc_poly1_q;
  logic [        CrcW-1:0]      live_crc_poly2_q;
  logic [SubblockCols-1:0][4:0] colperm_q;
  logic [SubblockCols-1:0][4:0] live_colperm_q;
  logic [SubblockCols-1:0]      colperm_seen;
  logic                         colperm_ok_q;
  logic [     NumSiso-1:0]      fence_mask_q;
  logic [     NumSiso-1:0]      fence_ack_q;
  logic [     NumSiso-1:0]      fence_bits;
  logic                         apply_bit;
  logic [             2:0]      entry_row;

  assign fence_bits = pwdata[NumSiso-1:0] & NumSiso'({{8{pstrb[1]}}, {8{pstrb[0]}}});
  assign apply_bit  = pwdata[0] && pstrb[0];
  assign entry_row  = word[2:0];

  // Read data and access errors
  always_comb begin
    hit = 1'b1;
    error = 1'b0;
    read_data = '0;
    case (word)
      WordCrcPoly1: read_data = 32'(crc_poly1_q);
      WordCrcPoly2: read_data = 32'(crc_poly2_q);
      WordApply: error = pwrite && apply_bit && !colperm_ok_q;
      WordLiveCrcPoly1: begin
        read_data = 32'(live_crc_poly1_q);
        error = pwrite;
      end
      WordLiveCrcPoly2: begin
        read_data = 32'(live_crc_poly2_q);
        error = pwrite;
      end
      WordFenceSet: error = pwrite && ((fence_mask_q | fence_bits) == '1);
      WordFenceClear: ;
      WordFenceMask: begin
        read_data = 32'(fence_mask_q);
        error = pwrite;
      end
      WordFenceAck: begin
        read_data = 32'(fence_ack_q);
        error = pwrite;
      end
      default: begin
        if (word[5:3] == GroupColPerm) begin
          for (int i = 0; i < 4; i++) begin
            read_data[8*i+:5] = colperm_q[4*entry_row+i];
          end
        end else if (word[5:3] == GroupLiveColPerm) begin
          for (int i = 0; i < 4; i++) begin
            read_data[8*i+:5] = live_colperm_q[4*entry_row+i];
          end
          error = pwrite;
        end else begin
          hit = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_poly1_q      <= CrcPoly1Default;
      crc_poly2_q      <= CrcPoly2Default;
      live_crc_poly1_q <= CrcPoly1Default;
      live_crc_poly2_q <= CrcPoly2Default;
      colperm_q        <= ColPermDefault;
      live_colperm_q   <= ColPermDefault;
      colperm_ok_q     <= 1'b1;
      fence_mask_q     <= '0;
      fence_ack_q      <= '0;
    end else begin
      fence_ack_q  <= dec_regs_fence_ack;
      colperm_ok_q <= (colperm_seen == '1);
      if (write) begin
        case (word)
          WordCrcPoly1:   crc_poly1_q <= CrcW'(merge(32'(crc_poly1_q), pwdata, pstrb));
          WordCrcPoly2:   crc_poly2_q <= CrcW'(merge(32'(crc_poly2_q), pwdata, pstrb));
          WordApply: begin
            if (apply_bit) begin
              live_crc_poly1_q <= crc_poly1_q;
              live_crc_poly2_q <= crc_poly2_q;
              live_colperm_q   <= colperm_q;
            end
          end
          WordFenceSet:   fence_mask_q <= fence_mask_q | fence_bits;
          WordFenceClear: fence_mask_q <= fence_mask_q & ~fence_bits;
          default: begin
            if (word[5:3] == GroupColPerm) begin
              for (int i = 0; i < 4; i++) begin
                if (pstrb[i]) begin
                  colperm_q[4*entry_row+i] <= pwdata[8*i+:5];
                end
              end
            end
          end
        endcase
      end
    end
  end

  // Staged column permutation check
  always_comb begin
    colperm_seen = '0;
    for (int i = 0; i < SubblockCols; i++) begin
      colperm_seen = colperm_seen | (SubblockCols'(1) << colperm_q[i]);
    end
  end

  assign regs_ctx_crc_poly1  = live_crc_poly1_q;
  assign regs_ctx_crc_poly2  = live_crc_poly2_q;
  assign regs_ctx_colperm    = live_colperm_q;
  assign regs_dec_fence_mask = fence_mask_q;

endmodule
