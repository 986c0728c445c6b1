// Random-stimulus top for running a proof harness's concurrent assertions in Verilator
module mct_fv_tb #(
    parameter int unsigned Cycles = 200000
);

  logic        clk;
  logic        rst_n;
  logic [63:0] stim;

  `FV_HARNESS #(`FV_PARAMS) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (stim)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    stim  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) begin
      @(negedge clk);
      stim = {$urandom(), $urandom()};
    end
    $display("PASS %s", `FV_NAME);
    $finish;
  end

endmodule
