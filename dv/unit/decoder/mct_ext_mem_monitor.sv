// Extrinsic write monitor, bound into every extrinsic memory
module mct_ext_mem_monitor
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax
) (
    input logic                                  clk,
    input logic [1:0][NumSiso-1:0]               wr_en,
    input logic [1:0][NumSiso-1:0][ExtAddrW-1:0] wr_addr,
    input logic [1:0][NumSiso-1:0][ExtHalfW-1:0] wr_data
);

  import "DPI-C" function void ext_write(
    input int half,
    input int bank,
    input int word,
    input int value
  );

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        if (wr_en[half][bank]) begin
          ext_write(half, bank, int'(wr_addr[half][bank]), int'($signed(
                    wr_data[half][bank][ExtW-1:0])));
        end
      end
    end
  end

endmodule

bind mct_ext_mem mct_ext_mem_monitor #(
    .NumSiso(NumSiso)
) u_ext_monitor (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
