// Extrinsic banks, an even and an odd half of NumSiso banks each, 12 bits a word
// (a duo-binary couple spans both halves, and the LTE code uses bits 7:0)
module mct_ext_mem
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso   = SisoMax,
    parameter int unsigned BankWords = ext_bank_words(NumSiso)
) (
    input  logic                                  clk,
    input  logic [1:0][NumSiso-1:0]               rd_en,
    input  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] rd_addr,
    output logic [1:0][NumSiso-1:0][ExtHalfW-1:0] rd_data,
    input  logic [1:0][NumSiso-1:0]               wr_en,
    input  logic [1:0][NumSiso-1:0][ExtAddrW-1:0] wr_addr,
    input  logic [1:0][NumSiso-1:0][ExtHalfW-1:0] wr_data
);

  localparam int unsigned RamAddrW = (BankWords > 1) ? $clog2(BankWords) : 1;

  if (BankWords > (1 << ExtAddrW)) begin : g_size_check
    $error("extrinsic bank of %0d words is beyond the address width", BankWords);
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar bank = 0; bank < NumSiso; bank++) begin : g_bank
      mct_ram_1r1w #(
          .Words(BankWords),
          .Width(ExtHalfW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en[half][bank]),
          .wr_addr(RamAddrW'(wr_addr[half][bank])),
          .wr_data(wr_data[half][bank]),
          .rd_en  (rd_en[half][bank]),
          .rd_addr(RamAddrW'(rd_addr[half][bank])),
          .rd_data(rd_data[half][bank])
      );
    end
  end

endmodule
