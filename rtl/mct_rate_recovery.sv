// Rate recovery and HARQ combining.
//
// Two jobs can be in flight. The front job builds its column tables, issues its
// LLR and HARQ-in reads and then waits for the single rate-recovery buffer,
// while the back job deinterleaves that buffer into its code block region. The
// combine pass folds the LLRs (and HARQ-in) into the buffer and, when it is the
// only pass, streams HARQ-out as it goes, otherwise a separate pass reads the
// buffer out. A job is reported after its last buffer write and the responses
// of its HARQ-out writes.
module mct_rate_recovery
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso  = 16,
    parameter int unsigned AxiDataW = 256
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the context unit
    input  logic       ctx_rr_job_valid,
    output logic       rr_ctx_job_ready,
    input  rr_job_t    ctx_rr_job,
    output logic       rr_ctx_done_valid,
    output rr_result_t rr_ctx_done,

    // LLR read client
    output logic                 rr_dma_llr_req_valid,
    input  logic                 dma_rr_llr_req_ready,
    output logic [    AddrW-1:0] rr_dma_llr_req_addr,
    output logic [DmaBeatsW-1:0] rr_dma_llr_req_beats,
    input  logic                 dma_rr_llr_valid,
    output logic                 rr_dma_llr_ready,
    input  logic [ AxiDataW-1:0] dma_rr_llr_data,
    input  logic                 dma_rr_llr_last,
    input  logic [          1:0] dma_rr_llr_resp,

    // HARQ-in read client
    output logic                 rr_dma_hin_req_valid,
    input  logic                 dma_rr_hin_req_ready,
    output logic [    AddrW-1:0] rr_dma_hin_req_addr,
    output logic [DmaBeatsW-1:0] rr_dma_hin_req_beats,
    input  logic                 dma_rr_hin_valid,
    output logic                 rr_dma_hin_ready,
    input  logic [ AxiDataW-1:0] dma_rr_hin_data,
    input  logic                 dma_rr_hin_last,
    input  logic [          1:0] dma_rr_hin_resp,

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

    // Code block buffer writes
    output logic      [         2:0][1:0][NumSiso-1:0]            rr_cb_wr_en,
    output logic      [         2:0][1:0][NumSiso-1:0][CbAddrW:0] rr_cb_wr_addr,
    output logic      [         2:0][1:0][NumSiso-1:0][  ChW-1:0] rr_cb_wr_data,
    output logic                                                  rr_cb_tail_wr_en,
    output logic      [JobSlotW-1:0]                              rr_cb_tail_wr_slot,
    output tail_llr_t                                             rr_cb_tail_wr_data
);

  localparam int unsigned Lanes = AxiDataW / 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Cols = SubblockCols;
  localparam int unsigned BufAddrW = $clog2(RowsMax);
  localparam int unsigned BeatCountW = EW - 3;
  localparam int unsigned ReqBeats = 16;
  localparam int unsigned ReqBeatsW = $clog2(ReqBeats);
  localparam int unsigned ReadCredit = 128;
  localparam int unsigned WriteCredit = 64;
  localparam int unsigned SetupW = 6;
  localparam int unsigned LiveW = EW + 1;
  localparam int unsigned PrefetchBeats = 16;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [7:0] DecErrFlag = 8'h80;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_SETUP,
    ST_WAIT,
    ST_WALK,
    ST_HOUT,
    ST_DRAIN,
    ST_PASS
  } state_e;

  // What the deinterleave pass keeps while the next job sets up
  typedef struct packed {
    logic [JobSlotW-1:0] slot;
    logic [RowsW-1:0] rows;
    logic [4:0] nd;
    logic [KW-1:0] k;
    logic [KW-1:0] filler;
    logic [LaneCountW-1:0] p;
    logic [KW-1:0] m;
    logic [CbAddrW-1:0] cb_base;
    logic [Cols-1:0][BufAddrW-1:0] word_init;
    logic [Cols-1:0][4:0] tau;
  } deint_cfg_t;

  state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // rv is already folded into k0 by the context unit
  rr_job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_accept;

  // Derived job values
  logic [NcbW-1:0] kpi_q;
  logic [NcbW-1:0] kw_q;
  logic [4:0] nd_q;
  logic [NcbW-1:0] k0_q;
  logic [NcbW-1:0] k0_index_q;
  logic k0_region_q;
  logic signed [LiveW-1:0] live_q;
  logic stream_q;
  logic [RowsW-1:0] rows_odd;
  logic combine;
  logic harq_out;
  logic hout_pass;
  logic [BeatCountW-1:0] kw_beats;
  logic [BeatCountW-1:0] k0_beat;
  logic k0_partial;

  // Column tables
  logic [SetupW-1:0] setup_col_q;
  logic [KW-1:0] acc_rows_q;
  logic [KW-1:0] acc_stride_q;
  logic [Cols-1:0][BufAddrW-1:0] word_init_q;
  logic [Cols-1:0][4:0] tau_q;
  logic [Cols-1:0][RowsW-1:0] null_rows_q;
  logic [Cols-1:0] v2_first_q;
  logic [Cols-1:0] v2_last_q;
  logic [4:0] k0_col_q;
  logic [NcbW-1:0] k0_col_start_q;
  logic setup_last;

  // Pass control
  logic walk_start;
  logic hout_start;
  logic hin_start;
  logic hout_stream_start;
  logic walk_done;
  logic hout_done;
  logic hout_pass_done_q;
  logic walk_kill;
  logic streams_quiet;
  logic hout_quiet;
  logic handoff;
  logic buffer_busy_q;

  // Back job: deinterleave and report
  logic back_valid_q;
  logic back_busy_q;
  deint_cfg_t back_cfg_q;
  logic back_error_q;
  logic [7:0] back_reason_q;
  logic back_hout_started_q;
  logic hout_back_q;
  logic deint_start_q;
  logic deint_reading;
  logic deint_done;
  logic report;

  // Errors of the front job
  logic error_q;
  logic [7:0] reason_q;
  logic llr_error;
  logic hin_error;
  logic hout_error;
  logic [7:0] hout_reason;
  logic hout_started_q;
  logic hout_stop;

  // DMA bookkeeping
  logic llr_beat;
  logic hin_beat;
  logic llr_issuing;
  logic hin_issuing;
  logic hout_issuing;
  logic hout_req_fire;
  logic [BeatCountW-1:0] llr_outstanding;
  logic [BeatCountW-1:0] hin_outstanding;
  logic [BeatCountW-1:0] hout_requested;
  logic [BeatCountW-1:0] hout_unused;
  logic [BeatCountW-1:0] hout_sent_q;
  logic [BeatCountW-1:0] hout_taken_q;
  logic [BeatCountW-1:0] hout_rsp_pending_q;
  logic [BeatCountW-1:0] hout_first_beats;
  logic [BeatCountW-1:0] hout_second_beats;
  logic [BeatCountW-1:0] hout_first_beats_q;
  logic [BeatCountW-1:0] hout_second_beats_q;
  logic [BeatCountW-1:0] hout_seg_beats;
  logic [BeatCountW-1:0] hout_seg_sent_q;
  logic hout_seg_q;
  logic hout_split_q;
  logic [AxiDataW/8-1:0] hout_upper_q;
  logic hout_pad_q;
  logic hout_beat_valid;
  logic hout_beat_ready;
  logic [AxiDataW-1:0] hout_beat_data;
  logic hout_send;
  logic walk_llr_ready;
  logic llr_prefetch_valid;
  logic llr_prefetch_empty;
  logic llr_prefetch_full;
  logic [AxiDataW-1:0] llr_prefetch_data;
  logic hin_prefetch_valid;
  logic hin_prefetch_empty;
  logic hin_prefetch_full;
  logic [AxiDataW-1:0] hin_prefetch_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beat counts come from the request side, so the last flags and some totals go unused
  logic [BeatCountW-1:0] llr_requested;
  logic [BeatCountW-1:0] hin_requested;
  logic [BeatCountW-1:0] hout_outstanding;
  logic llr_last_unused;
  logic hin_last_unused;
  logic [$clog2(PrefetchBeats+1)-1:0] llr_prefetch_count;
  logic [$clog2(PrefetchBeats+1)-1:0] hin_prefetch_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_hin_ready;

  // Buffer ports
  logic [2:0][Cols-1:0] walk_rd_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] walk_rd_addr;
  logic [2:0][Cols-1:0] deint_rd_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] deint_rd_addr;
  logic [2:0][Cols-1:0] buf_wr_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] buf_wr_addr;
  logic [2:0][Cols-1:0][SoftW-1:0] buf_wr_data;
  logic [2:0][Cols-1:0][SoftW-1:0] buf_rd_data;
  logic [2:0][Cols-1:0] buf_rd_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] buf_rd_addr;

  assign llr_last_unused = dma_rr_llr_last;
  assign hin_last_unused = dma_rr_hin_last;
  assign rr_ctx_job_ready = (state_q == ST_IDLE);
  assign job_accept = ctx_rr_job_valid && rr_ctx_job_ready;
  assign rows_odd = job_q.rows | RowsW'(1);
  assign combine = (job_q.harq == HARQ_COMBINE);
  assign harq_out = (job_q.harq == HARQ_STORE) || (job_q.harq == HARQ_COMBINE);
  assign hout_pass = harq_out && !stream_q;
  assign kw_beats = BeatCountW'(kw_q >> LaneW);
  assign k0_beat = BeatCountW'(k0_q >> LaneW);
  assign k0_partial = (k0_q[LaneW-1:0] != '0);

  // Front job sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (job_accept) begin
            state_q <= ST_PREP;
          end
        end
        ST_PREP: begin
          state_q <= ST_SETUP;
        end
        ST_SETUP: begin
          if (error_q) begin
            state_q <= ST_DRAIN;
          end else if (setup_last) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (error_q) begin
            state_q <= ST_DRAIN;
          end else if (!buffer_busy_q && !hout_back_q) begin
            state_q <= ST_WALK;
          end
        end
        ST_WALK: begin
          if (error_q) begin
            state_q <= ST_DRAIN;
          end else if (walk_done) begin
            state_q <= hout_pass ? ST_HOUT : ST_PASS;
          end
        end
        ST_HOUT: begin
          if (error_q) begin
            state_q <= ST_DRAIN;
          end else if (hout_pass_done_q && (hout_taken_q == kw_beats)) begin
            state_q <= ST_PASS;
          end
        end
        ST_DRAIN: begin
          if (streams_quiet) begin
            state_q <= ST_PASS;
          end
        end
        ST_PASS: begin
          if (!back_valid_q) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // The walk also waits for the back job's HARQ-out, which shares its beat FIFO
  assign walk_start = (state_q == ST_WAIT) && !buffer_busy_q && !hout_back_q && !error_q;
  assign hout_start = (state_q == ST_WALK) && walk_done && hout_pass && !error_q;
  assign hin_start = (state_q == ST_SETUP) && (setup_col_q == SetupW'(1)) && combine;
  assign hout_stream_start = (walk_start && stream_q) || hout_start;
  assign handoff = (state_q == ST_PASS) && !back_valid_q;

  // The walk belongs to the front job only while it combines or reads out
  assign walk_kill = error_q && ((state_q == ST_WALK) || (state_q == ST_HOUT));

  // Nothing requested is still on its way, in either direction
  assign hout_quiet = !hout_issuing && (hout_rsp_pending_q == '0);
  assign streams_quiet = (llr_outstanding == '0) && (hin_outstanding == '0) && !llr_issuing &&
                         !hin_issuing && hout_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hout_pass_done_q <= 1'b0;
    end else if (hout_start) begin
      hout_pass_done_q <= 1'b0;
    end else if (hout_done) begin
      hout_pass_done_q <= 1'b1;
    end
  end

  // Job capture and derived values
  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_q <= ctx_rr_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kpi_q       <= '0;
      kw_q        <= '0;
      nd_q        <= '0;
      k0_q        <= '0;
      k0_index_q  <= '0;
      k0_region_q <= 1'b0;
    end else if (state_q == ST_PREP) begin
      kpi_q       <= NcbW'(job_q.rows) << 5;
      kw_q        <= (NcbW'(job_q.rows) << 6) + (NcbW'(job_q.rows) << 5);
      nd_q        <= 5'((NcbW'(job_q.rows) << 5) - NcbW'(job_q.k) - NcbW'(4));
      k0_q        <= (job_q.k0 >= job_q.ncb) ? job_q.k0 - job_q.ncb : job_q.k0;
      k0_index_q  <= '0;
      k0_region_q <= 1'b0;
    end else if (state_q == ST_SETUP && setup_col_q == '0) begin
      // Index of k0 inside its array, for the column search below
      k0_region_q <= (k0_q >= kpi_q);
      k0_index_q  <= (k0_q >= kpi_q) ? (k0_q - kpi_q) >> 1 : k0_q;
    end
  end

  // Live positions below Ncb are at least Ncb - 3·ND - 2·F. When E fits in that,
  // the first pass is the only one and HARQ-out can stream from it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= '0;
      stream_q <= 1'b0;
    end else if (state_q == ST_PREP) begin
      live_q   <= LiveW'(job_q.ncb) - LiveW'(job_q.filler) - LiveW'(job_q.filler);
      stream_q <= 1'b0;
    end else if (state_q == ST_SETUP && setup_col_q == '0) begin
      live_q <= live_q - LiveW'(nd_q) - LiveW'({nd_q, 1'b0});
    end else if (state_q == ST_SETUP && setup_col_q == SetupW'(1)) begin
      stream_q <= harq_out && ($signed(LiveW'(job_q.e)) <= live_q);
    end
  end

  // Column tables, one column per cycle; the first cycle only loads the k0 index
  assign setup_last = (state_q == ST_SETUP) && (setup_col_q == SetupW'(Cols + 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_col_q    <= '0;
      acc_rows_q     <= '0;
      acc_stride_q   <= '0;
      k0_col_q       <= '0;
      k0_col_start_q <= '0;
    end else if (state_q == ST_PREP) begin
      setup_col_q  <= '0;
      acc_rows_q   <= '0;
      acc_stride_q <= '0;
    end else if (state_q == ST_SETUP && setup_col_q == '0) begin
      setup_col_q <= 1;
    end else if (state_q == ST_SETUP && !setup_last) begin
      setup_col_q  <= setup_col_q + 1'b1;
      acc_rows_q   <= acc_rows_q + KW'(job_q.rows);
      acc_stride_q <= acc_stride_q + KW'(rows_odd);
      if ((NcbW'(acc_rows_q) <= k0_index_q) &&
          (k0_index_q < NcbW'(acc_rows_q) + NcbW'(job_q.rows))) begin
        k0_col_q <= 5'(setup_col_q - 1'b1);
        k0_col_start_q <= k0_region_q ? kpi_q + (NcbW'(acc_rows_q) << 1) : NcbW'(acc_rows_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP && setup_col_q != '0 && !setup_last) begin
      logic [ 4:0] col;
      logic [ 4:0] perm;
      logic [KW:0] null_span;
      col  = 5'(setup_col_q - 1'b1);
      perm = job_q.colperm[col];
      word_init_q[acc_stride_q[4:0]] <= BufAddrW'(acc_stride_q >> 5);
      tau_q[perm] <= acc_stride_q[4:0];
      // Rows of this column that hold nulls or fillers in v0 and v1
      null_span = (KW + 1)'(nd_q) + (KW + 1)'(job_q.filler) - (KW + 1)'(perm);
      null_rows_q[col] <= null_span[KW] ? '0 : RowsW'((null_span + (KW + 1)'(31)) >> 5);
      v2_first_q[col]  <= (6'(perm) + 6'd1) < 6'(nd_q);
      v2_last_q[col]   <= (perm == 5'd31);
    end
  end

  // Error capture. HARQ-out responses belong to the back job while it still has
  // writes open, because the front job starts its own only after those.
  assign llr_beat = dma_rr_llr_valid && rr_dma_llr_ready;
  assign hin_beat = dma_rr_hin_valid && rr_dma_hin_ready;
  assign llr_error = llr_beat && (dma_rr_llr_resp != 2'b00);
  assign hin_error = hin_beat && (dma_rr_hin_resp != 2'b00);
  assign hout_error = dma_rr_hout_rsp_valid && (dma_rr_hout_rsp_resp != 2'b00);
  assign hout_reason = 8'(DMA_CH_HARQ_OUT) |
      ((dma_rr_hout_rsp_resp == RespDecErr) ? DecErrFlag : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q  <= 1'b0;
      reason_q <= '0;
    end else if (job_accept) begin
      error_q  <= 1'b0;
      reason_q <= '0;
    end else if (!error_q) begin
      if (llr_error) begin
        error_q  <= 1'b1;
        reason_q <= 8'(DMA_CH_LLR) | ((dma_rr_llr_resp == RespDecErr) ? DecErrFlag : '0);
      end else if (hin_error) begin
        error_q  <= 1'b1;
        reason_q <= 8'(DMA_CH_HARQ_IN) | ((dma_rr_hin_resp == RespDecErr) ? DecErrFlag : '0);
      end else if (hout_error && !hout_back_q) begin
        error_q  <= 1'b1;
        reason_q <= hout_reason;
      end
    end
  end

  // Read streams; after a read error every requested beat is drained and dropped
  mct_rr_req_gen #(
      .BeatBytes  (Lanes),
      .ReqBeats   (ReqBeats),
      .CreditBeats(ReadCredit),
      .CountW     (BeatCountW)
  ) u_llr_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (state_q == ST_PREP),
      .first_addr  (job_q.llr_addr),
      .first_beats (BeatCountW'((job_q.e + EW'(Lanes - 1)) >> LaneW)),
      .second_addr ('0),
      .second_beats('0),
      .enable      (1'b1),
      .stop        (error_q),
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
      .first_addr  (job_q.harq_in_addr + AddrW'({k0_beat, LaneW'(0)})),
      .first_beats (kw_beats - k0_beat),
      .second_addr (job_q.harq_in_addr),
      .second_beats(k0_beat + BeatCountW'(k0_partial)),
      .enable      (!hout_back_q),
      .stop        (error_q),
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
  // the other stream while it waits for one
  assign rr_dma_llr_ready   = error_q || !llr_prefetch_full;
  assign rr_dma_hin_ready   = error_q || !hin_prefetch_full;
  assign llr_prefetch_valid = !llr_prefetch_empty;
  assign hin_prefetch_valid = !hin_prefetch_empty;

  mct_rr_fifo #(
      .Depth(PrefetchBeats),
      .Width(AxiDataW)
  ) u_llr_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (job_accept),
      .push     (dma_rr_llr_valid && !error_q && !llr_prefetch_full),
      .push_data(dma_rr_llr_data),
      .pop      (llr_prefetch_valid && walk_llr_ready),
      .head_data(llr_prefetch_data),
      .empty    (llr_prefetch_empty),
      .full     (llr_prefetch_full),
      .count    (llr_prefetch_count)
  );

  mct_rr_fifo #(
      .Depth(PrefetchBeats),
      .Width(AxiDataW)
  ) u_hin_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (job_accept),
      .push     (dma_rr_hin_valid && !error_q && !hin_prefetch_full),
      .push_data(dma_rr_hin_data),
      .pop      (hin_prefetch_valid && walk_hin_ready),
      .head_data(hin_prefetch_data),
      .empty    (hin_prefetch_empty),
      .full     (hin_prefetch_full),
      .count    (hin_prefetch_count)
  );

  // HARQ-out writes. A streamed job writes from the beat of k0 to the end and then
  // from 0 up to k0, so the beat holding k0 goes out twice with split strobes.
  assign hout_first_beats = stream_q ? kw_beats - k0_beat : kw_beats;
  assign hout_second_beats = stream_q ? k0_beat + BeatCountW'(k0_partial) : '0;
  assign hout_stop = hout_back_q ? back_error_q : error_q;

  mct_rr_req_gen #(
      .BeatBytes  (Lanes),
      .ReqBeats   (ReqBeats),
      .CreditBeats(WriteCredit),
      .CountW     (BeatCountW)
  ) u_hout_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (hout_stream_start),
      .first_addr  (job_q.harq_out_addr + (stream_q ? AddrW'({k0_beat, LaneW'(0)}) : '0)),
      .first_beats (hout_first_beats),
      .second_addr (job_q.harq_out_addr),
      .second_beats(hout_second_beats),
      .enable      (1'b1),
      .stop        (hout_stop),
      .beat_done   (hout_send),
      .req_valid   (rr_dma_hout_req_valid),
      .req_ready   (dma_rr_hout_req_ready),
      .req_addr    (rr_dma_hout_req_addr),
      .req_beats   (rr_dma_hout_req_beats),
      .issuing     (hout_issuing),
      .requested   (hout_requested),
      .outstanding (hout_outstanding)
  );

  // After an error the accepted requests are completed with empty strobes and the
  // remaining beats are dropped. The switch waits for a beat on offer to be taken.
  assign hout_req_fire = rr_dma_hout_req_valid && dma_rr_hout_req_ready;
  assign hout_unused = hout_requested - hout_sent_q;
  assign hout_seg_beats = hout_seg_q ? hout_second_beats_q : hout_first_beats_q;
  assign rr_dma_hout_valid = (hout_unused != '0) && (hout_beat_valid || hout_pad_q);
  assign rr_dma_hout_data = hout_pad_q ? '0 : hout_beat_data;
  assign rr_dma_hout_last = (hout_seg_sent_q[ReqBeatsW-1:0] == ReqBeatsW'(ReqBeats - 1)) ||
      ((hout_seg_sent_q + 1'b1) == hout_seg_beats);
  assign hout_send = rr_dma_hout_valid && dma_rr_hout_ready;
  assign hout_beat_ready = hout_pad_q ? hout_beat_valid : hout_send;

  always_comb begin
    rr_dma_hout_strb = '1;
    if (hout_pad_q) begin
      rr_dma_hout_strb = '0;
    end else if (hout_split_q && !hout_seg_q && (hout_seg_sent_q == '0)) begin
      rr_dma_hout_strb = hout_upper_q;
    end else if (hout_split_q && hout_seg_q && ((hout_seg_sent_q + 1'b1) == hout_seg_beats)) begin
      rr_dma_hout_strb = ~hout_upper_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hout_sent_q         <= '0;
      hout_taken_q        <= '0;
      hout_seg_q          <= 1'b0;
      hout_seg_sent_q     <= '0;
      hout_first_beats_q  <= '0;
      hout_second_beats_q <= '0;
      hout_split_q        <= 1'b0;
      hout_upper_q        <= '0;
      hout_pad_q          <= 1'b0;
    end else if (hout_stream_start) begin
      hout_sent_q         <= '0;
      hout_taken_q        <= '0;
      hout_seg_q          <= 1'b0;
      hout_seg_sent_q     <= '0;
      hout_first_beats_q  <= hout_first_beats;
      hout_second_beats_q <= hout_second_beats;
      hout_split_q        <= stream_q && k0_partial;
      hout_upper_q        <= '1 << k0_q[LaneW-1:0];
      hout_pad_q          <= 1'b0;
    end else begin
      if (hout_send) begin
        hout_sent_q <= hout_sent_q + 1'b1;
        if ((hout_seg_sent_q + 1'b1) == hout_seg_beats) begin
          hout_seg_q      <= 1'b1;
          hout_seg_sent_q <= '0;
        end else begin
          hout_seg_sent_q <= hout_seg_sent_q + 1'b1;
        end
      end
      if (hout_beat_ready) begin
        hout_taken_q <= hout_taken_q + 1'b1;
      end
      if (hout_stop && !(rr_dma_hout_valid && !dma_rr_hout_ready)) begin
        hout_pad_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hout_rsp_pending_q <= '0;
      hout_started_q     <= 1'b0;
    end else begin
      hout_rsp_pending_q <= hout_rsp_pending_q + BeatCountW'(hout_req_fire) -
          BeatCountW'(dma_rr_hout_rsp_valid);
      if (job_accept) begin
        hout_started_q <= 1'b0;
      end else if (hout_req_fire && !hout_back_q) begin
        hout_started_q <= 1'b1;
      end
    end
  end

  // Combine and HARQ-out passes
  mct_rr_walk #(
      .AxiDataW(AxiDataW),
      .BufAddrW(BufAddrW)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_rows         (job_q.rows),
      .cfg_kpi          (kpi_q),
      .cfg_kw           (kw_q),
      .cfg_ncb          (job_q.ncb),
      .cfg_k0           (k0_q),
      .cfg_e            (job_q.e),
      .cfg_combine      (combine),
      .cfg_null_rows    (null_rows_q),
      .cfg_v2_first_null(v2_first_q),
      .cfg_v2_last_null (v2_last_q),
      .cfg_k0_col       (k0_col_q),
      .cfg_k0_col_start (k0_col_start_q),
      .cfg_k0_region    (k0_region_q),
      .cfg_hout_stream  (stream_q),
      .flush            (job_accept),
      .walk_start       (walk_start),
      .hout_start       (hout_start),
      .kill             (walk_kill),
      .walk_done        (walk_done),
      .hout_done        (hout_done),
      .llr_valid        (llr_prefetch_valid && !error_q),
      .llr_ready        (walk_llr_ready),
      .llr_data         (llr_prefetch_data),
      .hin_valid        (hin_prefetch_valid && !error_q),
      .hin_ready        (walk_hin_ready),
      .hin_data         (hin_prefetch_data),
      .hout_valid       (hout_beat_valid),
      .hout_ready       (hout_beat_ready),
      .hout_data        (hout_beat_data),
      .buf_rd_en        (walk_rd_en),
      .buf_rd_addr      (walk_rd_addr),
      .buf_rd_data      (buf_rd_data),
      .buf_wr_en        (buf_wr_en),
      .buf_wr_addr      (buf_wr_addr),
      .buf_wr_data      (buf_wr_data)
  );

  // Hand-over to the back job. Its HARQ-out writes may still be open, and the
  // tables are copied because the next job rebuilds them during the deinterleave.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_q        <= 1'b0;
      back_busy_q         <= 1'b0;
      back_error_q        <= 1'b0;
      back_reason_q       <= '0;
      back_hout_started_q <= 1'b0;
      hout_back_q         <= 1'b0;
      deint_start_q       <= 1'b0;
      buffer_busy_q       <= 1'b0;
    end else begin
      deint_start_q <= handoff && !error_q;
      if (handoff) begin
        back_valid_q        <= 1'b1;
        back_busy_q         <= !error_q;
        back_error_q        <= error_q;
        back_reason_q       <= reason_q;
        back_hout_started_q <= hout_started_q || (hout_req_fire && !hout_back_q);
        hout_back_q         <= harq_out && !hout_quiet;
      end else begin
        if (report) begin
          back_valid_q <= 1'b0;
        end
        if (deint_done) begin
          back_busy_q <= 1'b0;
        end
        if (hout_back_q && hout_error && !back_error_q) begin
          back_error_q  <= 1'b1;
          back_reason_q <= hout_reason;
        end
        if (hout_back_q && hout_req_fire) begin
          back_hout_started_q <= 1'b1;
        end
        if (hout_quiet) begin
          hout_back_q <= 1'b0;
        end
      end
      if (deint_start_q) begin
        buffer_busy_q <= 1'b1;
      end else if (!deint_reading) begin
        buffer_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      back_cfg_q.slot      <= job_q.slot;
      back_cfg_q.rows      <= job_q.rows;
      back_cfg_q.nd        <= nd_q;
      back_cfg_q.k         <= job_q.k;
      back_cfg_q.filler    <= job_q.filler;
      back_cfg_q.p         <= job_q.p;
      back_cfg_q.m         <= job_q.m;
      back_cfg_q.cb_base   <= job_q.cb_base;
      back_cfg_q.word_init <= word_init_q;
      back_cfg_q.tau       <= tau_q;
    end
  end

  // Deinterleave pass
  mct_rr_deint #(
      .NumSiso (NumSiso),
      .BufAddrW(BufAddrW)
  ) u_deint (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_rows          (back_cfg_q.rows),
      .cfg_nd            (back_cfg_q.nd),
      .cfg_k             (back_cfg_q.k),
      .cfg_filler        (back_cfg_q.filler),
      .cfg_p             (back_cfg_q.p),
      .cfg_m             (back_cfg_q.m),
      .cfg_cb_base       (back_cfg_q.cb_base),
      .cfg_slot          (back_cfg_q.slot),
      .cfg_word_init     (back_cfg_q.word_init),
      .cfg_tau           (back_cfg_q.tau),
      .start             (deint_start_q),
      .reading           (deint_reading),
      .done              (deint_done),
      .buf_rd_en         (deint_rd_en),
      .buf_rd_addr       (deint_rd_addr),
      .buf_rd_data       (buf_rd_data),
      .rr_cb_wr_en       (rr_cb_wr_en),
      .rr_cb_wr_addr     (rr_cb_wr_addr),
      .rr_cb_wr_data     (rr_cb_wr_data),
      .rr_cb_tail_wr_en  (rr_cb_tail_wr_en),
      .rr_cb_tail_wr_slot(rr_cb_tail_wr_slot),
      .rr_cb_tail_wr_data(rr_cb_tail_wr_data)
  );

  // Rate-recovery buffer
  assign buf_rd_en   = deint_reading ? deint_rd_en : walk_rd_en;
  assign buf_rd_addr = deint_reading ? deint_rd_addr : walk_rd_addr;

  mct_rr_buffer #(
      .BufAddrW(BufAddrW)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(buf_wr_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // Job report
  assign report = back_valid_q && !back_busy_q && !deint_start_q && !hout_back_q &&
                  !rr_ctx_done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ctx_done_valid <= 1'b0;
      rr_ctx_done       <= '0;
    end else begin
      rr_ctx_done_valid <= report;
      if (report) begin
        rr_ctx_done.slot         <= back_cfg_q.slot;
        rr_ctx_done.dma_error    <= back_error_q;
        rr_ctx_done.dma_reason   <= back_reason_q;
        rr_ctx_done.harq_partial <= back_hout_started_q && back_error_q;
      end
    end
  end

endmodule
