// LLR and HARQ-in reads of rate recovery.
//
// Each stream has its own request generator and a prefetch FIFO in front of
// the walk. LLR reads of the next job follow those of the front job, and every
// LLR beat is tagged with its job, so the walk only sees the front job's beats.
// HARQ-in belongs to the front job alone and is read from the beat of k0 to the
// end and then from 0, in the order the first pass visits the circular buffer.
// A halted job still takes every beat it requested and drops it.
module mct_rr_fetch
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW   = 256,
    parameter int unsigned BeatCountW = EW - 3
) (
    input logic clk,
    input logic rst_n,

    // Job values
    input logic                  front_load,
    input logic                  stop,
    input logic                  next_stop,
    input logic                  llr_stop,
    input logic                  llr_next,
    input logic [     AddrW-1:0] llr_addr,
    input logic [        EW-1:0] e,
    input logic [     AddrW-1:0] hin_addr,
    input logic [BeatCountW-1:0] kw_beats,
    input logic [BeatCountW-1:0] k0_beat,
    input logic                  k0_partial,
    input logic                  hout_back,
    input logic                  llr_start,
    input logic                  hin_start,

    // LLR read client
    output logic                 rr_dma_llr_req_valid,
    input  logic                 dma_rr_llr_req_ready,
    output logic [    AddrW-1:0] rr_dma_llr_req_addr,
    output logic [DmaBeatsW-1:0] rr_dma_llr_req_beats,
    input  logic                 dma_rr_llr_valid,
    output logic                 rr_dma_llr_ready,
    input  logic [ AxiDataW-1:0] dma_rr_llr_data,
    input  logic [          1:0] dma_rr_llr_resp,

    // HARQ-in read client
    output logic                 rr_dma_hin_req_valid,
    input  logic                 dma_rr_hin_req_ready,
    output logic [    AddrW-1:0] rr_dma_hin_req_addr,
    output logic [DmaBeatsW-1:0] rr_dma_hin_req_beats,
    input  logic                 dma_rr_hin_valid,
    output logic                 rr_dma_hin_ready,
    input  logic [ AxiDataW-1:0] dma_rr_hin_data,
    input  logic [          1:0] dma_rr_hin_resp,

    // Beats to the walk
    output logic                llr_valid,
    input  logic                llr_ready,
    output logic [AxiDataW-1:0] llr_data,
    output logic                hin_valid,
    input  logic                hin_ready,
    output logic [AxiDataW-1:0] hin_data,

    // Status
    output logic       llr_issuing,
    output logic       reads_quiet,
    output logic       llr_error,
    output logic       llr_error_next,
    output logic [7:0] llr_reason,
    output logic       hin_error,
    output logic [7:0] hin_reason
);

  localparam int unsigned Lanes = AxiDataW / 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned ReqBeats = 16;
  localparam int unsigned ReadCredit = 128;
  localparam int unsigned PrefetchBeats = 16;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [7:0] DecErrFlag = 8'h80;

  logic llr_beat;
  logic hin_beat;
  logic hin_issuing;
  logic [BeatCountW-1:0] llr_beats;
  logic [BeatCountW-1:0] hin_outstanding;
  logic llr_req_fire;
  logic llr_beat_front;
  logic front_q;
  logic [1:0][BeatCountW-1:0] owed_q;
  logic llr_beat_job;
  logic llr_beat_stop;
  logic llr_head_job;
  logic llr_head_front;
  logic llr_prefetch_empty;
  logic llr_prefetch_full;
  logic hin_prefetch_valid;
  logic hin_prefetch_empty;
  logic hin_prefetch_full;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beat counts come from the request side, so the totals and FIFO levels go unused
  logic [BeatCountW-1:0] llr_requested;
  logic [BeatCountW-1:0] llr_outstanding;
  logic [BeatCountW-1:0] hin_requested;
  logic [$clog2(PrefetchBeats+1)-1:0] llr_prefetch_count;
  logic [$clog2(PrefetchBeats+1)-1:0] hin_prefetch_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // LLR beats owed to each job, indexed by a job bit that flips whenever a job comes
  // to the front. The front job requests all of its beats before the next job starts,
  // so a beat is the front job's while the front job is owed any.
  assign llr_req_fire   = rr_dma_llr_req_valid && dma_rr_llr_req_ready;
  assign llr_beat_front = (owed_q[front_q] != '0);
  assign llr_beat_job   = llr_beat_front ? front_q : !front_q;
  assign llr_beat_stop  = llr_beat_front ? stop : next_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q <= 1'b0;
      owed_q  <= '0;
    end else begin
      if (front_load) begin
        front_q <= !front_q;
      end
      for (int job = 0; job < 2; job++) begin
        owed_q[job] <= owed_q[job] +
            ((llr_req_fire && ((llr_next ? !front_q : front_q) == 1'(job))) ?
            BeatCountW'(rr_dma_llr_req_beats) : '0) -
            BeatCountW'(llr_beat && (llr_beat_job == 1'(job)));
      end
    end
  end

  // Read errors
  assign llr_beat = dma_rr_llr_valid && rr_dma_llr_ready;
  assign hin_beat = dma_rr_hin_valid && rr_dma_hin_ready;
  assign llr_error = llr_beat && llr_beat_front && (dma_rr_llr_resp != 2'b00);
  assign llr_error_next = llr_beat && !llr_beat_front && (dma_rr_llr_resp != 2'b00);
  assign hin_error = hin_beat && (dma_rr_hin_resp != 2'b00);
  assign llr_reason = 8'(DMA_CH_LLR) | ((dma_rr_llr_resp == RespDecErr) ? DecErrFlag : '0);
  assign hin_reason = 8'(DMA_CH_HARQ_IN) | ((dma_rr_hin_resp == RespDecErr) ? DecErrFlag : '0);

  // The front job's reads are over when it is owed nothing, issues nothing and has
  // no beat left in the prefetch FIFO
  assign reads_quiet = !llr_beat_front && !(llr_issuing && !llr_next) && !llr_head_front &&
                       (hin_outstanding == '0) && !hin_issuing;

  // LLR requests. E rounded up to whole beats reaches 2^20 bytes, so the sum
  // takes one bit more than E.
  assign llr_beats = BeatCountW'(((EW + 1)'(e) + (EW + 1)'(Lanes - 1)) >> LaneW);

  mct_rr_req_gen #(
      .BeatBytes  (Lanes),
      .ReqBeats   (ReqBeats),
      .CreditBeats(ReadCredit),
      .CountW     (BeatCountW)
  ) u_llr_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (llr_start),
      .first_addr  (llr_addr),
      .first_beats (llr_beats),
      .second_addr ('0),
      .second_beats('0),
      .enable      (1'b1),
      .stop        (llr_stop),
      .beat_done   (llr_beat),
      .req_valid   (rr_dma_llr_req_valid),
      .req_ready   (dma_rr_llr_req_ready),
      .req_addr    (rr_dma_llr_req_addr),
      .req_beats   (rr_dma_llr_req_beats),
      .issuing     (llr_issuing),
      .requested   (llr_requested),
      .outstanding (llr_outstanding)
  );

  // HARQ-in reads wait for every HARQ-out write response of the back job
  mct_rr_req_gen #(
      .BeatBytes  (Lanes),
      .ReqBeats   (ReqBeats),
      .CreditBeats(ReadCredit),
      .CountW     (BeatCountW)
  ) u_hin_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (hin_start),
      .first_addr  (hin_addr + AddrW'({k0_beat, LaneW'(0)})),
      .first_beats (kw_beats - k0_beat),
      .second_addr (hin_addr),
      .second_beats(k0_beat + BeatCountW'(k0_partial)),
      .enable      (!hout_back),
      .stop        (stop),
      .beat_done   (hin_beat),
      .req_valid   (rr_dma_hin_req_valid),
      .req_ready   (dma_rr_hin_req_ready),
      .req_addr    (rr_dma_hin_req_addr),
      .req_beats   (rr_dma_hin_req_beats),
      .issuing     (hin_issuing),
      .requested   (hin_requested),
      .outstanding (hin_outstanding)
  );

  // Prefetch FIFOs free the DMA buffer share early, so the walk does not hold back
  // the other stream while it waits for one. A halted front job pops its own LLR
  // beats and drops them, which leaves the FIFO to the next job.
  assign rr_dma_llr_ready   = llr_beat_stop || !llr_prefetch_full;
  assign rr_dma_hin_ready   = stop || !hin_prefetch_full;
  assign llr_head_front     = !llr_prefetch_empty && (llr_head_job == front_q);
  assign hin_prefetch_valid = !hin_prefetch_empty;
  assign llr_valid          = llr_head_front && !stop;
  assign hin_valid          = hin_prefetch_valid && !stop;

  mct_fifo #(
      .Depth(PrefetchBeats),
      .Width(AxiDataW + 1)
  ) u_llr_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (dma_rr_llr_valid && !llr_beat_stop && !llr_prefetch_full),
      .push_data({llr_beat_job, dma_rr_llr_data}),
      .pop      (llr_head_front && (llr_ready || stop)),
      .head_data({llr_head_job, llr_data}),
      .empty    (llr_prefetch_empty),
      .full     (llr_prefetch_full),
      .count    (llr_prefetch_count)
  );

  mct_fifo #(
      .Depth(PrefetchBeats),
      .Width(AxiDataW)
  ) u_hin_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (front_load),
      .push     (dma_rr_hin_valid && !stop && !hin_prefetch_full),
      .push_data(dma_rr_hin_data),
      .pop      (hin_prefetch_valid && hin_ready),
      .head_data(hin_data),
      .empty    (hin_prefetch_empty),
      .full     (hin_prefetch_full),
      .count    (hin_prefetch_count)
  );

endmodule
