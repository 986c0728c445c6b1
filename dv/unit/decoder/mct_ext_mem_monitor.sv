// Extrinsic write monitor, bound into every extrinsic memory
module mct_ext_mem_monitor
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax,
    parameter int unsigned DataW   = ExtW
) (
    input logic                                  clk,
    input logic [1:0][NumSiso-1:0]               wr_en,
    input logic [1:0][NumSiso-1:0][ExtAddrW-1:0] wr_addr,
    input logic [1:0][NumSiso-1:0][   DataW-1:0] wr_data
);

  import "DPI-C" function void ext_write(
    input int half,
    input int bank,
    input int word,
    input int value
  );

  // Raw bank word, the bench reads the fields of each code from it
  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        if (wr_en[half][bank]) begin
          ext_write(half, bank, int'(wr_addr[half][bank]), int'(wr_data[half][bank]));
        end
      end
    end
  end

endmodule

// Take the bank width from the memory, because a duo-binary couple spreads its three
// 8-bit values over both halves
bind mct_ext_mem mct_ext_mem_monitor #(
    .NumSiso(NumSiso),
    .DataW  ($bits(wr_data) / (2 * NumSiso))
) u_ext_monitor (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
