// Proof and simulation harness for mct_dma_rd_buffer
module mct_fv_rd_buffer #(
    parameter int unsigned Words = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  // Sequence numbers wrap at 16, well past any size we prove
  localparam int unsigned SeqW = 4;

  logic            wr_en;
  logic            out_valid;
  logic            out_ready;
  logic [SeqW-1:0] out_data;
  logic            empty;
  logic [SeqW-1:0] wr_seq_q;
  logic [SeqW-1:0] rd_seq_q;
  logic [SeqW-1:0] held;
  logic            stalled;

  // The DMA issues a burst only when the client's share has room for it
  assign held = wr_seq_q - rd_seq_q;
  assign wr_en = stim[0] && (held < SeqW'(Words));
  assign out_ready = stim[1] || stim[2];

  mct_dma_rd_buffer #(
      .Words(Words),
      .Width(SeqW)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (wr_en),
      .wr_data  (wr_seq_q),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .empty    (empty)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq_q <= '0;
      rd_seq_q <= '0;
    end else begin
      if (wr_en) begin
        wr_seq_q <= wr_seq_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        rd_seq_q <= rd_seq_q + 1'b1;
      end
    end
  end

  // Cycles with data held but nothing offered
  localparam int unsigned Latency = 2;
  logic [1:0] stalled_q;

  assign stalled = (held != '0) && !out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= '0;
    end else if (!stalled) begin
      stalled_q <= '0;
    end else if (stalled_q != 2'd3) begin
      stalled_q <= stalled_q + 1'b1;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_order :
  assert property (@(posedge clk) !rst_n || !(out_valid && out_ready) || out_data == rd_seq_q);
  a_offered :
  assert property (@(posedge clk) !rst_n || !out_valid || held != '0);
  a_empty :
  assert property (@(posedge clk) !rst_n || empty == (held == '0));
  a_latency :
  assert property (@(posedge clk) !rst_n || stalled_q <= 2'(Latency));
`else
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |-> out_data == rd_seq_q);
  a_offered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> held != '0);
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (held == '0));
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) stalled [* Latency] |=> !stalled);
`endif

endmodule
