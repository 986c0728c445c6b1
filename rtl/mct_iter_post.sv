// Stop checks, output writes and block results, in the order they were posted
//
// Each job carries the context of its block, so a retiring block can finish
// its CRC and output while other blocks decode. A check job answers the stop
// rule of its context with one read of the decisions, which runs the CRC and
// compares them with the other buffer as asked. A final job runs the CRC if it
// is still owed, writes the decisions and reports the block after the write
// response. A hard-decision buffer stays held, in every segment of the job's
// group, until every job that reads it is done.
module mct_iter_post
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso    = SisoMax,
    parameter  int unsigned AxiDataW   = 256,
    localparam int unsigned Segments   = pack_segments(NumSiso),
    localparam int unsigned ColumnRows = ChunkRows / NumSiso,
    localparam int unsigned WordW      = $clog2(hd_words(NumSiso))
) (
    input logic clk,
    input logic rst_n,

    input logic push,
    input post_job_t push_job,
    output logic push_ready,
    output logic [Segments-1:0][1:0] hold,

    output logic verdict_valid,
    output logic [SegmentW-1:0] verdict_ctx,
    output logic verdict_crc_pass,
    output logic verdict_stable,

    output logic rd_en,
    output logic [WordW-1:0] rd_word,
    input logic [1:0][1:0][NumSiso-1:0][ColumnRows-1:0] rd_data,

    output logic dec_dma_out_req_valid,
    input logic dma_dec_out_req_ready,
    output logic [AddrW-1:0] dec_dma_out_req_addr,
    output logic [DmaBeatsW-1:0] dec_dma_out_req_beats,
    output logic dec_dma_out_valid,
    input logic dma_dec_out_ready,
    output logic [AxiDataW-1:0] dec_dma_out_data,
    output logic [AxiDataW/8-1:0] dec_dma_out_strb,
    output logic dec_dma_out_last,
    input logic dma_dec_out_rsp_valid,
    input logic [1:0] dma_dec_out_rsp_resp,

    output logic result_valid,
    output dec_result_t result,
    output logic idle
);

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatShift = $clog2(AxiDataW);
  localparam int unsigned ByteShift = $clog2(BeatBytes);
  localparam int unsigned WordsPerBeat = AxiDataW / ChunkBits;
  localparam int unsigned WordIdxW = (WordsPerBeat > 1) ? $clog2(WordsPerBeat) : 1;
  localparam int unsigned HoldW = $clog2(PostDepth + 2);
  localparam logic [7:0] OutputReason = 8'(DMA_CH_OUTPUT);
  localparam logic [7:0] DecerrFlag = 8'h80;

  typedef enum logic [3:0] {
    PU_IDLE,
    PU_START,
    PU_PREPARE,
    PU_READ,
    PU_VERDICT,
    PU_REQUEST,
    PU_OUTPUT
  } post_state_e;

  post_state_e state_q;
  post_job_t job_q;
  post_job_t fifo_head;
  logic fifo_empty;
  logic fifo_full;
  logic [$clog2(PostDepth+1)-1:0] fifo_count;
  logic pop;

  mct_fifo #(
      .Width($bits(post_job_t)),
      .Depth(PostDepth)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (push),
      .push_data(push_job),
      .pop      (pop),
      .head_data(fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign push_ready = !fifo_full;
  assign pop = (state_q == PU_IDLE) && !fifo_empty;

  // Reader and CRC
  logic reader_start;
  logic [4:0] reader_pad;
  logic reader_valid;
  logic reader_ready;
  logic [ChunkBits-1:0] reader_data;
  logic reader_last;
  logic reader_changed;
  logic reader_busy;
  logic crc_prepare;
  logic crc_ready;
  logic crc_zero;

  mct_iter_reader #(
      .NumSiso(NumSiso)
  ) u_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (reader_start),
      .cfg_p        (job_q.p),
      .cfg_m        (job_q.m),
      .cfg_lead     (job_q.ctx),
      .cfg_group_log(job_q.group_log),
      .pad          (reader_pad),
      .buffer       (job_q.buffer),
      .rd_en        (rd_en),
      .rd_word      (rd_word),
      .rd_data      (rd_data),
      .out_valid    (reader_valid),
      .out_ready    (reader_ready),
      .out_data     (reader_data),
      .out_last     (reader_last),
      .changed      (reader_changed),
      .busy         (reader_busy)
  );

  mct_iter_crc u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .prepare (crc_prepare),
      .poly    (job_q.poly),
      .ready   (crc_ready),
      .clear   (crc_prepare),
      .in_valid(reader_valid && (state_q == PU_READ) && job_q.need_crc),
      .in_data (reader_data),
      .zero    (crc_zero)
  );

  // Output beats
  logic request_fire;
  logic written_full;
  logic [AxiDataW-1:0] beat_q;
  logic [WordIdxW-1:0] word_idx_q;
  logic beat_full_q;
  logic [DmaBeatsW-1:0] beats_left_q;
  logic [BeatBytes-1:0] last_strb_q;
  logic [ByteShift-1:0] tail_bytes;
  logic beat_fire;
  logic word_fire;

  assign tail_bytes = job_q.k[ByteShift+2:3];
  assign word_fire = reader_valid && reader_ready && (state_q == PU_OUTPUT);
  assign beat_fire = dec_dma_out_valid && dma_dec_out_ready;

  assign dec_dma_out_req_valid = (state_q == PU_REQUEST) && !written_full;
  assign request_fire = dec_dma_out_req_valid && dma_dec_out_req_ready;
  assign dec_dma_out_req_addr = job_q.out_addr;
  assign dec_dma_out_req_beats = (DmaBeatsW'(job_q.k) + DmaBeatsW'(AxiDataW - 1)) >> BeatShift;
  assign dec_dma_out_valid = beat_full_q;
  assign dec_dma_out_data = beat_q;
  assign dec_dma_out_last = (beats_left_q == DmaBeatsW'(1));
  assign dec_dma_out_strb = dec_dma_out_last ? last_strb_q : '1;

  assign reader_ready = (state_q == PU_READ) || ((state_q == PU_OUTPUT) && !beat_full_q);
  assign reader_pad = (state_q == PU_REQUEST) ? 5'd0 : 5'(-job_q.k);
  assign reader_start = ((state_q == PU_PREPARE) && crc_ready) || request_fire;
  assign crc_prepare = (state_q == PU_START) && (job_q.kind != POST_REPORT) && job_q.need_crc;

  always_ff @(posedge clk) begin
    if (state_q == PU_REQUEST) begin
      beat_q <= '0;
      word_idx_q <= '0;
      beats_left_q <= dec_dma_out_req_beats;
      for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
        last_strb_q[byte_index] <= (tail_bytes == '0) || (byte_index < int'(tail_bytes));
      end
    end else begin
      if (beat_fire) begin
        beat_q <= '0;
        beats_left_q <= beats_left_q - 1'b1;
      end
      if (word_fire) begin
        beat_q[word_idx_q*ChunkBits+:ChunkBits] <= reader_data;
        word_idx_q <= (word_idx_q == WordIdxW'(WordsPerBeat - 1)) ? '0 : word_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_full_q <= 1'b0;
    end else if (word_fire && (reader_last || word_idx_q == WordIdxW'(WordsPerBeat - 1))) begin
      beat_full_q <= 1'b1;
    end else if (beat_fire) begin
      beat_full_q <= 1'b0;
    end
  end

  // Job sequence
  logic read_last;
  logic reading_done;

  assign read_last = (state_q == PU_READ) && reader_valid && reader_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PU_IDLE;
    end else begin
      case (state_q)
        PU_IDLE: if (pop) state_q <= PU_START;
        PU_START: begin
          if (job_q.kind == POST_REPORT) state_q <= PU_IDLE;
          else if (job_q.need_crc || (job_q.kind == POST_CHECK)) state_q <= PU_PREPARE;
          else state_q <= PU_REQUEST;
        end
        PU_PREPARE: if (crc_ready) state_q <= PU_READ;
        PU_READ: if (read_last) state_q <= PU_VERDICT;
        PU_VERDICT: state_q <= (job_q.kind == POST_CHECK) ? PU_IDLE : PU_REQUEST;
        PU_REQUEST: if (request_fire) state_q <= PU_OUTPUT;
        PU_OUTPUT: if (beat_fire && dec_dma_out_last) state_q <= PU_IDLE;
        default: state_q <= PU_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      job_q <= fifo_head;
    end else if (state_q == PU_VERDICT) begin
      job_q.crc_pass <= crc_zero;
      job_q.need_crc <= 1'b0;
    end
  end

  // The compare is complete here, because the reader sets changed no later than it
  // queues the last word
  assign verdict_valid = (state_q == PU_VERDICT) && (job_q.kind == POST_CHECK);
  assign verdict_ctx = job_q.ctx;
  assign verdict_crc_pass = job_q.need_crc && crc_zero;
  assign verdict_stable = job_q.compare && !reader_changed;

  // Buffer holds per segment, counted from the post until the job has read its
  // buffer. A compare reads the other buffer as well.
  function automatic logic in_group(int unsigned segment, logic [SegmentW-1:0] lead,
                                    logic [GroupLogW-1:0] group_log);
    return (segment >= int'(lead)) && (segment < int'(lead) + (1 << group_log));
  endfunction

  logic [Segments-1:0][1:0][HoldW-1:0] hold_q;
  logic [Segments-1:0][1:0] hold_add;
  logic [Segments-1:0][1:0] hold_remove;

  assign reading_done = ((state_q == PU_VERDICT) && (job_q.kind == POST_CHECK)) ||
      ((state_q == PU_OUTPUT) && beat_fire && dec_dma_out_last);

  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_hold
      assign hold_add[segment][buffer] = push && (push_job.kind != POST_REPORT) && in_group(
          segment, push_job.ctx, push_job.group_log
      ) && ((push_job.buffer == 1'(buffer)) || push_job.compare);
      assign hold_remove[segment][buffer] = reading_done && in_group(
          segment, job_q.ctx, job_q.group_log
      ) && ((job_q.buffer == 1'(buffer)) || job_q.compare);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_q[segment][buffer] <= '0;
        end else if (hold_add[segment][buffer] && !hold_remove[segment][buffer]) begin
          hold_q[segment][buffer] <= hold_q[segment][buffer] + 1'b1;
        end else if (hold_remove[segment][buffer] && !hold_add[segment][buffer]) begin
          hold_q[segment][buffer] <= hold_q[segment][buffer] - 1'b1;
        end
      end

      assign hold[segment][buffer] = (hold_q[segment][buffer] != '0);
    end
  end

  // A written block waits for its write response here while the unit goes on with the next
  // job. Responses come back in request order, and a block is reported in the cycle after
  // its response, or at once for a skipped block.
  typedef struct packed {
    logic [JobSlotW-1:0] slot;
    logic [IterW-1:0] iterations;
    logic crc_checked;
    logic crc_pass;
  } written_t;

  written_t written_push;
  written_t written_head;
  logic written_empty;
  logic [1:0] response_head;
  logic response_empty;
  logic response_full;
  logic report_result;
  logic written_result;
  logic [$clog2(PostDepth+1)-1:0] written_count;
  logic [$clog2(PostDepth+1)-1:0] response_count;

  assign written_push = '{
          slot: job_q.slot,
          iterations: job_q.iterations,
          crc_checked: job_q.crc_checked,
          crc_pass: job_q.crc_checked && job_q.crc_pass
      };

  mct_fifo #(
      .Width($bits(written_t)),
      .Depth(PostDepth)
  ) u_written_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     ((state_q == PU_OUTPUT) && beat_fire && dec_dma_out_last),
      .push_data(written_push),
      .pop      (written_result),
      .head_data(written_head),
      .empty    (written_empty),
      .full     (written_full),
      .count    (written_count)
  );

  mct_fifo #(
      .Width(2),
      .Depth(PostDepth)
  ) u_response_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (dma_dec_out_rsp_valid),
      .push_data(dma_dec_out_rsp_resp),
      .pop      (written_result),
      .head_data(response_head),
      .empty    (response_empty),
      .full     (response_full),
      .count    (response_count)
  );

  assign report_result  = (state_q == PU_START) && (job_q.kind == POST_REPORT);
  assign written_result = !written_empty && !response_empty && !report_result;

  always_comb begin
    result = '{
        slot: written_head.slot,
        aborted: 1'b0,
        iterations: written_head.iterations,
        crc_checked: written_head.crc_checked,
        crc_pass: written_head.crc_pass,
        dma_error: response_head[1],
        dma_reason: response_head[1] ? (OutputReason | (response_head[0] ? DecerrFlag : '0)) : '0
    };
    if (report_result) begin
      result = '{
          slot: job_q.slot,
          aborted: job_q.aborted,
          iterations: job_q.iterations,
          crc_checked: job_q.crc_checked,
          crc_pass: job_q.crc_checked && job_q.crc_pass,
          dma_error: 1'b0,
          dma_reason: '0
      };
    end
  end

  assign result_valid = report_result || written_result;

  assign idle = (state_q == PU_IDLE) && fifo_empty && !reader_busy && written_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  // The level is only watched by the checker
  logic unused_count;
  assign unused_count = ^{fifo_count, written_count, response_count, response_full};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
