// Code block reads and engine starts, reported to the bench through DPI
module mct_cb_read_monitor
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso = SisoMax
) (
    input logic                                    clk,
    input logic [2:0][1:0][NumSiso-1:0]            rd_en,
    input logic [2:0][1:0][NumSiso-1:0][CbAddrW:0] rd_addr
);

  import "DPI-C" function void cb_read(
    input int bank,
    input int addr
  );

  // Every step of a block reads the systematic stream in the even half, which is enough to
  // place the block in its region and group
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumSiso; bank++) begin
      if (rd_en[0][0][bank]) cb_read(bank, int'(rd_addr[0][0][bank]));
    end
  end

endmodule

module mct_engine_work_monitor (
    input logic clk,
    input logic rst_n,
    input logic in_valid
);

  import "DPI-C" function int engine_register(input string path);
  import "DPI-C" function void engine_start(input int id);

  int   id;
  logic in_valid_q;

  // The bench numbers the engines by sorting these paths
  initial id = engine_register($sformatf("%m"));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
      if (in_valid && !in_valid_q) engine_start(id);
    end
  end

endmodule

bind mct_cb_buffer mct_cb_read_monitor #(
    .NumSiso(NumSiso)
) u_read_monitor (
    .clk    (clk),
    .rd_en  (dec_cb_rd_en),
    .rd_addr(dec_cb_rd_addr)
);

bind mct_siso mct_engine_work_monitor u_work_monitor (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid)
);
