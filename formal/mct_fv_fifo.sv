// Proof and simulation harness for mct_fifo
module mct_fv_fifo #(
    parameter int unsigned Depth = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  // Sequence numbers wrap at 16, well past any depth we prove
  localparam int unsigned SeqW = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              flush;
  logic              push;
  logic              pop;
  logic [  SeqW-1:0] head_data;
  logic              empty;
  logic              full;
  logic [CountW-1:0] count;
  logic [  SeqW-1:0] push_seq_q;
  logic [  SeqW-1:0] pop_seq_q;

  // Legal stimulus
  assign flush = stim[0] && stim[1] && stim[2];
  assign pop   = stim[3] && !empty;
  assign push  = stim[4] && (!full || pop);

  mct_fifo #(
      .Depth(Depth),
      .Width(SeqW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (push),
      .push_data(push_seq_q),
      .pop      (pop),
      .head_data(head_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // Pushed and popped sequence numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_seq_q <= '0;
      pop_seq_q  <= '0;
    end else if (flush) begin
      pop_seq_q <= push_seq_q;
    end else begin
      if (push) begin
        push_seq_q <= push_seq_q + 1'b1;
      end
      if (pop) begin
        pop_seq_q <= pop_seq_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_order :
  assert property (@(posedge clk) !rst_n || !pop || head_data == pop_seq_q);
  a_count :
  assert property (@(posedge clk) !rst_n || SeqW'(count) == push_seq_q - pop_seq_q);
  a_bounds :
  assert property (@(posedge clk) !rst_n || (!(full && empty) && count <= Depth));
`else
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_data == pop_seq_q);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) SeqW'(count) == push_seq_q - pop_seq_q);
  a_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) !(full && empty) && count <= Depth);
`endif

endmodule
