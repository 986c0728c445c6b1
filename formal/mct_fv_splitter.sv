// Proof and simulation harness for mct_dma_splitter
module mct_fv_splitter
  import mct_pkg::*;
#(
    parameter int unsigned ByteShift = 5
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  localparam int unsigned BeatAddrW = AddrW - ByteShift;
  localparam int unsigned PageIdxW = 12 - ByteShift;
  localparam int unsigned MaxBurst = 16;

  logic                 req_valid;
  logic                 req_ready;
  logic [    AddrW-1:0] req_addr;
  logic [DmaBeatsW-1:0] req_beats;
  logic                 burst_valid;
  logic                 burst_ready;
  logic [    AddrW-1:0] burst_addr;
  logic [          4:0] burst_len;
  logic                 burst_last;
  logic                 idle;
  logic [BeatAddrW-1:0] burst_beat;

  // Requests are bus aligned, and mostly short so that the walks end often
  assign req_valid = stim[0];
  assign req_addr = {stim[8+:BeatAddrW], ByteShift'(0)};
  assign req_beats = stim[1] ? stim[63:48] : DmaBeatsW'(stim[53:48]);
  assign burst_ready = stim[2] || stim[3];

  mct_dma_splitter #(
      .ByteShift(ByteShift)
  ) u_splitter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_addr   (req_addr),
      .req_beats  (req_beats),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst_addr (burst_addr),
      .burst_len  (burst_len),
      .burst_last (burst_last),
      .idle       (idle)
  );

  assign burst_beat = burst_addr[AddrW-1:ByteShift];

  // Expected walk: the request on the burst output and at most one behind it
  logic [BeatAddrW-1:0] head_beat_q;
  logic [DmaBeatsW-1:0] head_left_q;
  logic [BeatAddrW-1:0] next_beat_q;
  logic [DmaBeatsW-1:0] next_left_q;
  logic                 next_valid_q;
  logic                 overrun_q;
  logic [BeatAddrW-1:0] head_beat;
  logic [DmaBeatsW-1:0] head_left;
  logic [BeatAddrW-1:0] next_beat;
  logic [DmaBeatsW-1:0] next_left;
  logic                 next_valid;
  logic                 overrun;

  always_comb begin
    head_beat  = head_beat_q;
    head_left  = head_left_q;
    next_beat  = next_beat_q;
    next_left  = next_left_q;
    next_valid = next_valid_q;
    overrun    = overrun_q;

    if (burst_valid && burst_ready) begin
      head_beat = head_beat + BeatAddrW'(burst_len);
      head_left = head_left - DmaBeatsW'(burst_len);
    end
    if (head_left == '0 && next_valid) begin
      head_beat  = next_beat;
      head_left  = next_left;
      next_valid = 1'b0;
    end

    if (req_valid && req_ready && req_beats != '0) begin
      if (head_left == '0) begin
        head_beat = req_addr[AddrW-1:ByteShift];
        head_left = req_beats;
      end else if (!next_valid) begin
        next_beat  = req_addr[AddrW-1:ByteShift];
        next_left  = req_beats;
        next_valid = 1'b1;
      end else begin
        overrun = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_beat_q  <= '0;
      head_left_q  <= '0;
      next_beat_q  <= '0;
      next_left_q  <= '0;
      next_valid_q <= 1'b0;
      overrun_q    <= 1'b0;
    end else begin
      head_beat_q  <= head_beat;
      head_left_q  <= head_left;
      next_beat_q  <= next_beat;
      next_left_q  <= next_left;
      next_valid_q <= next_valid;
      overrun_q    <= overrun;
    end
  end

  // Previous cycle, for the hold and bubble checks
  logic              held_q;
  logic              starved_q;
  logic              starved;
  logic [ AddrW-1:0] held_addr_q;
  logic [       4:0] held_len_q;
  logic              held_last_q;
  logic [PageIdxW:0] page_end;

  assign starved  = (head_left_q != '0) && !burst_valid;
  assign page_end = (PageIdxW + 1)'(burst_beat[PageIdxW-1:0]) + (PageIdxW + 1)'(burst_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      starved_q <= 1'b0;
    end else begin
      held_q    <= burst_valid && !burst_ready;
      starved_q <= starved;
    end
  end

  always_ff @(posedge clk) begin
    held_addr_q <= burst_addr;
    held_len_q  <= burst_len;
    held_last_q <= burst_last;
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  // Helper invariants on the walk registers, so that k-induction closes
  logic                 walk_busy;
  logic [BeatAddrW-1:0] walk_beat;
  logic [DmaBeatsW-1:0] walk_left;
  logic [DmaBeatsW-1:0] output_left;

  assign walk_busy   = u_splitter.busy_q;
  assign walk_beat   = u_splitter.beat_addr_q;
  assign walk_left   = u_splitter.remaining_q;
  assign output_left = burst_valid ? DmaBeatsW'(burst_len) : '0;

  h_busy :
  assert property (@(posedge clk) !rst_n || !walk_busy || walk_left != '0);
  h_last :
  assert property (@(posedge clk) !rst_n || !burst_valid || burst_last || walk_busy);
  h_next :
  assert property (@(posedge clk) !rst_n || !next_valid_q ||
      (burst_valid && burst_last && walk_busy && next_left_q == walk_left &&
       next_beat_q == walk_beat));
  h_head :
  assert property (@(posedge clk) !rst_n || next_valid_q ||
      (head_left_q == (walk_busy ? walk_left : '0) + output_left &&
       (!walk_busy || walk_beat == head_beat_q + BeatAddrW'(output_left))));

  a_length :
  assert property (@(posedge clk) !rst_n || !burst_valid ||
      (burst_len != '0 && burst_len <= 5'(MaxBurst)));
  a_page :
  assert property (@(posedge clk) !rst_n || !burst_valid || page_end <= (1 << PageIdxW));
  a_in_order :
  assert property (@(posedge clk) !rst_n || !burst_valid ||
      (burst_beat == head_beat_q && DmaBeatsW'(burst_len) <= head_left_q &&
       burst_last == (DmaBeatsW'(burst_len) == head_left_q)));
  a_one_behind :
  assert property (@(posedge clk) !rst_n || !overrun_q);
  a_idle :
  assert property (@(posedge clk) !rst_n || idle == (head_left_q == '0 && !next_valid_q));
  a_hold :
  assert property (@(posedge clk) !rst_n || !held_q ||
      (burst_valid && burst_addr == held_addr_q && burst_len == held_len_q &&
       burst_last == held_last_q));
  a_bubble :
  assert property (@(posedge clk) !rst_n || !(starved_q && starved));
`else
  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> burst_len != '0 && burst_len <= 5'(MaxBurst));
  a_page :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> page_end <= (1 << PageIdxW));
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> burst_beat == head_beat_q && DmaBeatsW'(burst_len) <= head_left_q &&
      burst_last == (DmaBeatsW'(burst_len) == head_left_q));
  a_one_behind :
  assert property (@(posedge clk) disable iff (!rst_n) !overrun_q);
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle == (head_left_q == '0 && !next_valid_q));
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid && !burst_ready |=> burst_valid && $stable(
      burst_addr
  ) && $stable(
      burst_len
  ) && $stable(
      burst_last
  ));
  a_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) starved |=> !starved);
`endif

endmodule
