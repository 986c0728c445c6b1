// HARQ-out writes of rate recovery.
//
// Beats come from the walk in buffer order and go out in requests of up to 16
// beats. A streamed job writes from the beat of k0 to the end and then from 0 up
// to k0, so the beat holding k0 goes out twice with split strobes. After an
// error or an abort the beats still owed to accepted requests go out with empty
// strobes, and the stream then never counts as finished.
module mct_rr_hout_write
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW   = 256,
    parameter int unsigned BeatCountW = EW - 3
) (
    input logic clk,
    input logic rst_n,

    // Job values
    input logic                            start,
    input logic                            stop,
    input logic                            stream,
    input logic [               AddrW-1:0] addr,
    input logic [          BeatCountW-1:0] kw_beats,
    input logic [          BeatCountW-1:0] k0_beat,
    input logic                            k0_partial,
    input logic [$clog2(AxiDataW / 8)-1:0] k0_lane,
    input logic                            front_load,
    input logic                            hout_back,

    // Beats from the walk
    input  logic                beat_valid,
    output logic                beat_ready,
    input  logic [AxiDataW-1:0] beat_data,

    // HARQ-out write client
    output logic                  rr_dma_hout_req_valid,
    input  logic                  dma_rr_hout_req_ready,
    output logic [     AddrW-1:0] rr_dma_hout_req_addr,
    output logic [ DmaBeatsW-1:0] rr_dma_hout_req_beats,
    output logic                  rr_dma_hout_valid,
    input  logic                  dma_rr_hout_ready,
    output logic [  AxiDataW-1:0] rr_dma_hout_data,
    output logic [AxiDataW/8-1:0] rr_dma_hout_strb,
    output logic                  rr_dma_hout_last,
    input  logic                  dma_rr_hout_rsp_valid,
    input  logic [           1:0] dma_rr_hout_rsp_resp,

    // Status
    output logic                  issuing,
    output logic                  quiet,
    output logic                  req_fire,
    output logic [BeatCountW-1:0] taken,
    output logic                  started,
    output logic                  finished,
    output logic                  error,
    output logic [           7:0] reason
);

  localparam int unsigned Lanes = AxiDataW / 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned ReqBeats = 16;
  localparam int unsigned ReqBeatsW = $clog2(ReqBeats);
  localparam int unsigned WriteCredit = 64;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [7:0] DecErrFlag = 8'h80;

  logic send;
  logic [BeatCountW-1:0] requested;
  logic [BeatCountW-1:0] unused;
  logic [BeatCountW-1:0] sent_q;
  logic [BeatCountW-1:0] taken_q;
  logic [BeatCountW-1:0] rsp_pending_q;
  logic [BeatCountW-1:0] first_beats;
  logic [BeatCountW-1:0] second_beats;
  logic [BeatCountW-1:0] first_beats_q;
  logic [BeatCountW-1:0] second_beats_q;
  logic [BeatCountW-1:0] seg_beats;
  logic [BeatCountW-1:0] seg_sent_q;
  logic seg_q;
  logic split_q;
  logic [Lanes-1:0] upper_q;
  logic pad_q;
  logic started_q;
  logic finished_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Responses are counted per request here, so the beat count of the generator goes unused
  logic [BeatCountW-1:0] outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  assign taken = taken_q;
  assign started = started_q;
  assign finished = finished_q;
  assign error = dma_rr_hout_rsp_valid && (dma_rr_hout_rsp_resp != 2'b00);
  assign reason = 8'(DMA_CH_HARQ_OUT) | ((dma_rr_hout_rsp_resp == RespDecErr) ? DecErrFlag : '0);

  // Nothing requested is still on its way
  assign quiet = !issuing && (rsp_pending_q == '0);

  // Requests
  assign first_beats = stream ? kw_beats - k0_beat : kw_beats;
  assign second_beats = stream ? k0_beat + BeatCountW'(k0_partial) : '0;

  mct_rr_req_gen #(
      .BeatBytes  (Lanes),
      .ReqBeats   (ReqBeats),
      .CreditBeats(WriteCredit),
      .CountW     (BeatCountW)
  ) u_hout_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .first_addr  (addr + (stream ? AddrW'({k0_beat, LaneW'(0)}) : '0)),
      .first_beats (first_beats),
      .second_addr (addr),
      .second_beats(second_beats),
      .enable      (1'b1),
      .stop        (stop),
      .beat_done   (send),
      .req_valid   (rr_dma_hout_req_valid),
      .req_ready   (dma_rr_hout_req_ready),
      .req_addr    (rr_dma_hout_req_addr),
      .req_beats   (rr_dma_hout_req_beats),
      .issuing     (issuing),
      .requested   (requested),
      .outstanding (outstanding)
  );

  // Write beats. The switch to padding waits for a beat on offer to be taken.
  assign req_fire = rr_dma_hout_req_valid && dma_rr_hout_req_ready;
  assign unused = requested - sent_q;
  assign seg_beats = seg_q ? second_beats_q : first_beats_q;
  assign rr_dma_hout_valid = (unused != '0) && (beat_valid || pad_q);
  assign rr_dma_hout_data = pad_q ? '0 : beat_data;
  assign rr_dma_hout_last = (seg_sent_q[ReqBeatsW-1:0] == ReqBeatsW'(ReqBeats - 1)) ||
      ((seg_sent_q + 1'b1) == seg_beats);
  assign send = rr_dma_hout_valid && dma_rr_hout_ready;
  assign beat_ready = pad_q ? beat_valid : send;

  always_comb begin
    rr_dma_hout_strb = '1;
    if (pad_q) begin
      rr_dma_hout_strb = '0;
    end else if (split_q && !seg_q && (seg_sent_q == '0)) begin
      rr_dma_hout_strb = upper_q;
    end else if (split_q && seg_q && ((seg_sent_q + 1'b1) == seg_beats)) begin
      rr_dma_hout_strb = ~upper_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q         <= '0;
      taken_q        <= '0;
      seg_q          <= 1'b0;
      seg_sent_q     <= '0;
      first_beats_q  <= '0;
      second_beats_q <= '0;
      split_q        <= 1'b0;
      upper_q        <= '0;
      pad_q          <= 1'b0;
      finished_q     <= 1'b0;
    end else if (start) begin
      sent_q         <= '0;
      taken_q        <= '0;
      seg_q          <= 1'b0;
      seg_sent_q     <= '0;
      first_beats_q  <= first_beats;
      second_beats_q <= second_beats;
      split_q        <= stream && k0_partial;
      upper_q        <= '1 << k0_lane;
      pad_q          <= 1'b0;
      finished_q     <= 1'b0;
    end else begin
      if (send) begin
        sent_q <= sent_q + 1'b1;
        if (!pad_q && seg_q == (second_beats_q != '0) && (seg_sent_q + 1'b1) == seg_beats) begin
          finished_q <= 1'b1;
        end
        if ((seg_sent_q + 1'b1) == seg_beats) begin
          seg_q      <= 1'b1;
          seg_sent_q <= '0;
        end else begin
          seg_sent_q <= seg_sent_q + 1'b1;
        end
      end
      if (beat_ready) begin
        taken_q <= taken_q + 1'b1;
      end
      if (stop && !(rr_dma_hout_valid && !dma_rr_hout_ready)) begin
        pad_q <= 1'b1;
      end
    end
  end

  // Responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pending_q <= '0;
      started_q     <= 1'b0;
    end else begin
      rsp_pending_q <= rsp_pending_q + BeatCountW'(req_fire) - BeatCountW'(dma_rr_hout_rsp_valid);
      if (front_load) begin
        started_q <= 1'b0;
      end else if (req_fire && !hout_back) begin
        started_q <= 1'b1;
      end
    end
  end

endmodule
