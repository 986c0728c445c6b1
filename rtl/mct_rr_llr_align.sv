// LLR byte aligner: bus beats in, a window of one beat of bytes out
module mct_rr_llr_align #(
    parameter int unsigned AxiDataW = 256
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 flush,
    input  logic                                 in_valid,
    output logic                                 in_ready,
    input  logic [            AxiDataW-1:0]      in_data,
    output logic [          AxiDataW/8-1:0][7:0] window,
    output logic [$clog2(AxiDataW/8)+2-1:0]      avail,
    input  logic                                 take,
    input  logic [    $clog2(AxiDataW/8):0]      take_count
);

  localparam int unsigned Lanes = AxiDataW / 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned AvailW = LaneW + 2;
  localparam int unsigned Slots = 3;

  logic [Slots-1:0][AxiDataW-1:0] beats_q;
  logic [1:0] filled_q;
  logic [LaneW-1:0] offset_q;
  logic [LaneW:0] offset_sum;
  logic drop;
  logic accept;
  logic [1:0] filled_after_drop;

  assign in_ready = (filled_q != 2'(Slots));
  assign accept = in_valid && in_ready;
  assign avail = AvailW'({filled_q, LaneW'(0)}) - AvailW'(offset_q);

  // Window starts at the byte offset in the two oldest beats
  assign window = AxiDataW'({beats_q[1], beats_q[0]} >> {offset_q, 3'b000});

  assign offset_sum = {1'b0, offset_q} + (take ? take_count : '0);
  assign drop = offset_sum[LaneW];
  assign filled_after_drop = filled_q - 2'(drop);

  // Occupancy and offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
      offset_q <= '0;
    end else if (flush) begin
      filled_q <= '0;
      offset_q <= '0;
    end else begin
      filled_q <= filled_after_drop + 2'(accept);
      offset_q <= offset_sum[LaneW-1:0];
    end
  end

  // Beat slots, oldest in slot 0
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (drop && slot < Slots - 1) begin
        beats_q[slot] <= beats_q[slot+1];
      end
    end
    if (accept) begin
      beats_q[filled_after_drop] <= in_data;
    end
  end

endmodule
