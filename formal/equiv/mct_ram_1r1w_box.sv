// Black box of the RAM wrapper for equivalence proofs of the logic around it
(* blackbox *)
module mct_ram_1r1w #(
    parameter  int unsigned Words     = 64,
    parameter  int unsigned Width     = 8,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data
);
endmodule
