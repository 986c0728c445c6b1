// Rate-recovery buffer: arrays v0, v1 and v2 of 32 byte-wide banks
module mct_rr_buffer
  import mct_pkg::*;
#(
    parameter int unsigned BufAddrW = 8
) (
    input  logic                                       clk,
    input  logic [2:0][SubblockCols-1:0]               wr_en,
    input  logic [2:0][SubblockCols-1:0][BufAddrW-1:0] wr_addr,
    input  logic [2:0][SubblockCols-1:0][   SoftW-1:0] wr_data,
    input  logic [2:0][SubblockCols-1:0]               rd_en,
    input  logic [2:0][SubblockCols-1:0][BufAddrW-1:0] rd_addr,
    output logic [2:0][SubblockCols-1:0][   SoftW-1:0] rd_data
);

  for (genvar array = 0; array < 3; array++) begin : g_array
    for (genvar bank = 0; bank < SubblockCols; bank++) begin : g_bank
      mct_ram_1r1w #(
          .Words(RowsMax),
          .Width(SoftW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en[array][bank]),
          .wr_addr(wr_addr[array][bank]),
          .wr_data(wr_data[array][bank]),
          .rd_en  (rd_en[array][bank]),
          .rd_addr(rd_addr[array][bank]),
          .rd_data(rd_data[array][bank])
      );
    end
  end

endmodule
