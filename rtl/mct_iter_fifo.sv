// Small flop FIFO
module mct_iter_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ Width-1:0] push_data,
    input  logic              pop,
    output logic [ Width-1:0] head,
    output logic              empty,
    output logic              full,
    output logic [CountW-1:0] count
);

  logic [ Width-1:0] entry_q  [Depth];
  logic [  PtrW-1:0] rd_ptr_q;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) entry_q[wr_ptr_q] <= push_data;
  end

  assign head  = entry_q[rd_ptr_q];
  assign empty = (count_q == '0);
  assign full  = (count_q == CountW'(Depth));
  assign count = count_q;

endmodule
