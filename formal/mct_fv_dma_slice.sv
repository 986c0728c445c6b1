// Proof and simulation harness for mct_dma_slice
module mct_fv_dma_slice (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  // Sequence numbers wrap at 16, past the two entries the slice holds
  localparam int unsigned SeqW = 4;

  logic            in_valid;
  logic            in_ready;
  logic            out_valid;
  logic            out_ready;
  logic [SeqW-1:0] out_data;
  logic [SeqW-1:0] in_seq_q;
  logic [SeqW-1:0] out_seq_q;
  logic            in_held_q;

  // A source keeps its offer up until it is taken
  assign in_valid  = in_held_q || stim[0];
  assign out_ready = stim[1] || stim[2];

  mct_dma_slice #(
      .Width(SeqW)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_seq_q),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_held_q <= 1'b0;
      in_seq_q  <= '0;
      out_seq_q <= '0;
    end else begin
      in_held_q <= in_valid && !in_ready;
      if (in_valid && in_ready) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
    end
  end

  // Previous cycle, for the hold and back-pressure checks
  logic            stalled_q;
  logic [SeqW-1:0] stalled_data_q;
  logic [SeqW-1:0] held;

  assign held = in_seq_q - out_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_data_q <= out_data;
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_order :
  assert property (@(posedge clk) !rst_n || !(out_valid && out_ready) || out_data == out_seq_q);
  a_offered :
  assert property (@(posedge clk) !rst_n || out_valid == (held != '0));
  a_capacity :
  assert property (@(posedge clk) !rst_n || held <= 2);
  a_hold :
  assert property (@(posedge clk) !rst_n || !stalled_q ||
      (out_valid && out_data == stalled_data_q));
  a_ready :
  assert property (@(posedge clk) !rst_n || in_ready || stalled_q);
`else
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready |-> out_data == out_seq_q);
  a_offered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0));
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> stalled_q);
`endif

endmodule
