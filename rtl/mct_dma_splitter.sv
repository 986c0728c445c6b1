// Cuts one client request into bursts of at most 16 beats inside 4 KB pages
module mct_dma_splitter
  import mct_pkg::*;
#(
    parameter int unsigned ByteShift = 5
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 req_valid,
    output logic                 req_ready,
    input  logic [    AddrW-1:0] req_addr,
    input  logic [DmaBeatsW-1:0] req_beats,
    output logic                 burst_valid,
    input  logic                 burst_ready,
    output logic [    AddrW-1:0] burst_addr,
    output logic [          4:0] burst_len,
    output logic                 burst_last,
    output logic                 idle
);

  localparam int unsigned MaxBurst = 16;
  localparam int unsigned PageIdxW = 12 - ByteShift;
  localparam int unsigned BeatAddrW = AddrW - ByteShift;
  localparam logic [PageIdxW:0] BeatsPerPage = (PageIdxW + 1)'(1 << PageIdxW);

  logic                 busy_q;
  logic [BeatAddrW-1:0] beat_addr_q;
  logic [DmaBeatsW-1:0] remaining_q;
  logic                 burst_valid_q;
  logic [BeatAddrW-1:0] burst_beat_addr_q;
  logic [          4:0] burst_len_q;
  logic                 burst_last_q;

  logic [   PageIdxW:0] to_page_end;
  logic [          4:0] next_len;
  logic                 next_last;
  logic                 load_burst;

  // Length of the next burst
  always_comb begin
    to_page_end = BeatsPerPage - {1'b0, beat_addr_q[PageIdxW-1:0]};
    next_len = 5'(MaxBurst);
    if (remaining_q < DmaBeatsW'(next_len)) begin
      next_len = remaining_q[4:0];
    end
    if (to_page_end < (PageIdxW + 1)'(next_len)) begin
      next_len = to_page_end[4:0];
    end
    next_last = (remaining_q == DmaBeatsW'(next_len));
  end

  assign load_burst = busy_q && (!burst_valid_q || burst_ready);

  // Request walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      burst_valid_q <= 1'b0;
    end else begin
      if (req_valid && req_ready && (req_beats != '0)) begin
        busy_q <= 1'b1;
      end else if (load_burst && next_last) begin
        busy_q <= 1'b0;
      end
      if (load_burst) begin
        burst_valid_q <= 1'b1;
      end else if (burst_ready) begin
        burst_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      beat_addr_q <= req_addr[AddrW-1:ByteShift];
      remaining_q <= req_beats;
    end else if (load_burst) begin
      beat_addr_q <= beat_addr_q + BeatAddrW'(next_len);
      remaining_q <= remaining_q - DmaBeatsW'(next_len);
    end
    if (load_burst) begin
      burst_beat_addr_q <= beat_addr_q;
      burst_len_q       <= next_len;
      burst_last_q      <= next_last;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Requests are bus aligned, so the byte offset is dropped
  logic unused_offset;
  assign unused_offset = ^req_addr[ByteShift-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_ready     = !busy_q;
  assign burst_valid   = burst_valid_q;
  assign burst_addr    = {burst_beat_addr_q, {ByteShift{1'b0}}};
  assign burst_len     = burst_len_q;
  assign burst_last    = burst_last_q;
  assign idle          = !busy_q && !burst_valid_q;

endmodule
