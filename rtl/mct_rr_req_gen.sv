// DMA request issue for one rate recovery stream, up to two segments
module mct_rr_req_gen
  import mct_pkg::*;
#(
    parameter int unsigned BeatBytes = 32,
    parameter int unsigned ReqBeats = 16,
    parameter int unsigned CreditBeats = 128,
    parameter int unsigned CountW = 17
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic [    AddrW-1:0] first_addr,
    input  logic [   CountW-1:0] first_beats,
    input  logic [    AddrW-1:0] second_addr,
    input  logic [   CountW-1:0] second_beats,
    input  logic                 enable,
    input  logic                 stop,
    input  logic                 beat_done,
    output logic                 req_valid,
    input  logic                 req_ready,
    output logic [    AddrW-1:0] req_addr,
    output logic [DmaBeatsW-1:0] req_beats,
    output logic                 issuing,
    output logic [   CountW-1:0] requested,
    output logic [   CountW-1:0] outstanding
);

  localparam logic [CountW-1:0] ReqBeatsMax = CountW'(ReqBeats);
  localparam logic [CountW-1:0] Credit = CountW'(CreditBeats);

  logic [AddrW-1:0] addr_q;
  logic [CountW-1:0] left_q;
  logic [AddrW-1:0] next_addr_q;
  logic [CountW-1:0] next_left_q;
  logic issuing_q;
  logic hold_q;
  logic [CountW-1:0] requested_q;
  logic [CountW-1:0] outstanding_q;
  logic [CountW-1:0] chunk;
  logic credit_ok;
  logic fire;

  assign chunk = (left_q > ReqBeatsMax) ? ReqBeatsMax : left_q;
  assign credit_ok = (outstanding_q + ReqBeatsMax) <= Credit;

  // Once raised, valid stays up until the transfer whatever stop does
  assign req_valid = issuing_q && (hold_q || (enable && !stop && credit_ok));
  assign req_addr = addr_q;
  assign req_beats = DmaBeatsW'(chunk);
  assign fire = req_valid && req_ready;

  assign issuing = issuing_q;
  assign requested = requested_q;
  assign outstanding = outstanding_q;

  // Segment walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q      <= '0;
      left_q      <= '0;
      next_addr_q <= '0;
      next_left_q <= '0;
      issuing_q   <= 1'b0;
      hold_q      <= 1'b0;
    end else if (start) begin
      addr_q      <= first_addr;
      left_q      <= first_beats;
      next_addr_q <= second_addr;
      next_left_q <= second_beats;
      issuing_q   <= (first_beats != '0);
      hold_q      <= 1'b0;
    end else begin
      hold_q <= req_valid && !req_ready;
      if (fire) begin
        if (chunk == left_q) begin
          addr_q      <= next_addr_q;
          left_q      <= next_left_q;
          next_left_q <= '0;
          issuing_q   <= (next_left_q != '0) && !stop;
        end else begin
          addr_q <= addr_q + AddrW'(ReqBeats * BeatBytes);
          left_q <= left_q - chunk;
          issuing_q <= !stop;
        end
      end else if (stop && !req_valid) begin
        issuing_q <= 1'b0;
      end
    end
  end

  // Beat accounting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q   <= '0;
      outstanding_q <= '0;
    end else begin
      if (start) begin
        requested_q <= '0;
      end else if (fire) begin
        requested_q <= requested_q + chunk;
      end
      outstanding_q <= outstanding_q + (fire ? chunk : '0) - CountW'(beat_done);
    end
  end

endmodule
