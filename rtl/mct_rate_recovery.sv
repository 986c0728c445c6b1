// Rate recovery and HARQ combining.
//
// Jobs run one at a time through the single rate-recovery buffer. After a short
// setup that builds the per-column tables, the combine pass folds the LLR
// stream (and HARQ-in for combine jobs) into the buffer, an optional pass
// streams the buffer to HARQ-out, and the deinterleave pass fills the job's
// code block region. A job is reported once its last buffer write and its
// HARQ-out write responses are in.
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
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [7:0] DecErrFlag = 8'h80;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_SETUP,
    ST_WALK,
    ST_HOUT,
    ST_DEINT,
    ST_FINISH
  } state_e;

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
  logic [RowsW-1:0] rows_odd;
  logic combine;
  logic harq_out;
  logic [BeatCountW-1:0] kw_beats;
  logic [BeatCountW-1:0] k0_beat;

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
  logic deint_start;
  logic walk_done;
  logic hout_done;
  logic hout_pass_done_q;
  logic deint_done;
  logic walk_kill;
  logic streams_quiet;

  // Errors
  logic read_error_q;
  logic hout_error_q;
  logic error_q;
  logic [7:0] reason_q;
  logic llr_error;
  logic hin_error;
  logic hout_error;
  logic hout_started_q;

  // DMA bookkeeping
  logic llr_beat;
  logic hin_beat;
  logic llr_issuing;
  logic hin_issuing;
  logic hout_issuing;
  logic [BeatCountW-1:0] llr_outstanding;
  logic [BeatCountW-1:0] hin_outstanding;
  logic [BeatCountW-1:0] hout_requested;
  logic [BeatCountW-1:0] hout_unused;
  logic [BeatCountW-1:0] hout_sent_q;
  logic [BeatCountW-1:0] hout_taken_q;
  logic [BeatCountW-1:0] hout_rsp_pending_q;
  logic hout_beat_valid;
  logic hout_beat_ready;
  logic [AxiDataW-1:0] hout_beat_data;
  logic hout_send;
  logic hout_drop;
  logic walk_llr_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beat counts come from the request side, so the last flags and some totals go unused
  logic [BeatCountW-1:0] llr_requested;
  logic [BeatCountW-1:0] hin_requested;
  logic [BeatCountW-1:0] hout_outstanding;
  logic llr_last_unused;
  logic hin_last_unused;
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
  assign kw_beats = BeatCountW'(kw_q >> LaneW);
  assign k0_beat = BeatCountW'(k0_q >> LaneW);

  // Job sequence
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
            state_q <= ST_FINISH;
          end else if (setup_last) begin
            state_q <= ST_WALK;
          end
        end
        ST_WALK: begin
          if (read_error_q) begin
            state_q <= ST_FINISH;
          end else if (walk_done) begin
            state_q <= harq_out ? ST_HOUT : ST_DEINT;
          end
        end
        ST_HOUT: begin
          if (hout_pass_done_q && (hout_taken_q == kw_beats)) begin
            state_q <= error_q ? ST_FINISH : ST_DEINT;
          end
        end
        ST_DEINT: begin
          if (deint_done) begin
            state_q <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (streams_quiet) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign walk_start = (state_q == ST_SETUP) && setup_last && !error_q;
  assign hout_start = (state_q == ST_WALK) && walk_done && harq_out && !read_error_q;
  assign deint_start = ((state_q == ST_WALK) && walk_done && !harq_out && !read_error_q) ||
                       ((state_q == ST_HOUT) && hout_pass_done_q && (hout_taken_q == kw_beats) &&
                        !error_q);
  assign walk_kill = read_error_q;

  // Nothing requested is still on its way, in either direction
  assign streams_quiet = (llr_outstanding == '0) && (hin_outstanding == '0) && !llr_issuing &&
                         !hin_issuing && !hout_issuing && (hout_rsp_pending_q == '0);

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

  // Error capture
  assign llr_beat   = dma_rr_llr_valid && rr_dma_llr_ready;
  assign hin_beat   = dma_rr_hin_valid && rr_dma_hin_ready;
  assign llr_error  = llr_beat && (dma_rr_llr_resp != 2'b00);
  assign hin_error  = hin_beat && (dma_rr_hin_resp != 2'b00);
  assign hout_error = dma_rr_hout_rsp_valid && (dma_rr_hout_rsp_resp != 2'b00);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q <= 1'b0;
      hout_error_q <= 1'b0;
      error_q      <= 1'b0;
      reason_q     <= '0;
    end else if (job_accept) begin
      read_error_q <= 1'b0;
      hout_error_q <= 1'b0;
      error_q      <= 1'b0;
      reason_q     <= '0;
    end else if (!error_q) begin
      if (llr_error) begin
        read_error_q <= 1'b1;
        error_q      <= 1'b1;
        reason_q     <= 8'(DMA_CH_LLR) | ((dma_rr_llr_resp == RespDecErr) ? DecErrFlag : '0);
      end else if (hin_error) begin
        read_error_q <= 1'b1;
        error_q      <= 1'b1;
        reason_q     <= 8'(DMA_CH_HARQ_IN) | ((dma_rr_hin_resp == RespDecErr) ? DecErrFlag : '0);
      end else if (hout_error) begin
        hout_error_q <= 1'b1;
        error_q <= 1'b1;
        reason_q <= 8'(DMA_CH_HARQ_OUT) | ((dma_rr_hout_rsp_resp == RespDecErr) ? DecErrFlag : '0);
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

  // HARQ-in reads wait for every earlier HARQ-out write response
  mct_rr_req_gen #(
      .BeatBytes  (Lanes),
      .ReqBeats   (ReqBeats),
      .CreditBeats(ReadCredit),
      .CountW     (BeatCountW)
  ) u_hin_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       ((state_q == ST_SETUP) && (setup_col_q == SetupW'(1)) && combine),
      .first_addr  (job_q.harq_in_addr + AddrW'({k0_beat, LaneW'(0)})),
      .first_beats (kw_beats - k0_beat),
      .second_addr (job_q.harq_in_addr),
      .second_beats(BeatCountW'(k0_q >> LaneW) + BeatCountW'(k0_q[LaneW-1:0] != '0)),
      .enable      (hout_rsp_pending_q == '0),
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

  assign rr_dma_llr_ready = read_error_q || walk_llr_ready;
  assign rr_dma_hin_ready = read_error_q || walk_hin_ready;

  // HARQ-out writes
  mct_rr_req_gen #(
      .BeatBytes  (Lanes),
      .ReqBeats   (ReqBeats),
      .CreditBeats(WriteCredit),
      .CountW     (BeatCountW)
  ) u_hout_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (hout_start),
      .first_addr  (job_q.harq_out_addr),
      .first_beats (kw_beats),
      .second_addr ('0),
      .second_beats('0),
      .enable      (1'b1),
      .stop        (error_q),
      .beat_done   (hout_send),
      .req_valid   (rr_dma_hout_req_valid),
      .req_ready   (dma_rr_hout_req_ready),
      .req_addr    (rr_dma_hout_req_addr),
      .req_beats   (rr_dma_hout_req_beats),
      .issuing     (hout_issuing),
      .requested   (hout_requested),
      .outstanding (hout_outstanding)
  );

  // Beats beyond the accepted requests are dropped once requests have stopped
  assign hout_unused = hout_requested - hout_sent_q;
  assign rr_dma_hout_valid = hout_beat_valid && (hout_unused != '0);
  assign rr_dma_hout_data = hout_beat_data;
  assign rr_dma_hout_strb = '1;
  assign rr_dma_hout_last = (hout_sent_q[ReqBeatsW-1:0] == ReqBeatsW'(ReqBeats - 1)) ||
      ((hout_sent_q + 1'b1) == kw_beats);
  assign hout_send = rr_dma_hout_valid && dma_rr_hout_ready;
  assign hout_drop = hout_beat_valid && hout_error_q && !hout_issuing && !rr_dma_hout_req_valid &&
                     (hout_unused == '0);
  assign hout_beat_ready = hout_send || hout_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hout_sent_q        <= '0;
      hout_taken_q       <= '0;
      hout_rsp_pending_q <= '0;
      hout_started_q     <= 1'b0;
    end else begin
      if (hout_start) begin
        hout_sent_q  <= '0;
        hout_taken_q <= '0;
      end else begin
        if (hout_send) begin
          hout_sent_q <= hout_sent_q + 1'b1;
        end
        if (hout_beat_ready) begin
          hout_taken_q <= hout_taken_q + 1'b1;
        end
      end
      hout_rsp_pending_q <= hout_rsp_pending_q
          + BeatCountW'(rr_dma_hout_req_valid && dma_rr_hout_req_ready)
          - BeatCountW'(dma_rr_hout_rsp_valid);
      if (job_accept) begin
        hout_started_q <= 1'b0;
      end else if (rr_dma_hout_req_valid && dma_rr_hout_req_ready) begin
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
      .flush            (job_accept),
      .walk_start       (walk_start),
      .hout_start       (hout_start),
      .kill             (walk_kill),
      .walk_done        (walk_done),
      .hout_done        (hout_done),
      .llr_valid        (dma_rr_llr_valid && !read_error_q),
      .llr_ready        (walk_llr_ready),
      .llr_data         (dma_rr_llr_data),
      .hin_valid        (dma_rr_hin_valid && !read_error_q),
      .hin_ready        (walk_hin_ready),
      .hin_data         (dma_rr_hin_data),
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

  // Deinterleave pass
  mct_rr_deint #(
      .NumSiso (NumSiso),
      .BufAddrW(BufAddrW)
  ) u_deint (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_rows          (job_q.rows),
      .cfg_nd            (nd_q),
      .cfg_k             (job_q.k),
      .cfg_filler        (job_q.filler),
      .cfg_p             (job_q.p),
      .cfg_m             (job_q.m),
      .cfg_cb_base       (job_q.cb_base),
      .cfg_slot          (job_q.slot),
      .cfg_word_init     (word_init_q),
      .cfg_tau           (tau_q),
      .start             (deint_start),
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
  assign buf_rd_en   = (state_q == ST_DEINT) ? deint_rd_en : walk_rd_en;
  assign buf_rd_addr = (state_q == ST_DEINT) ? deint_rd_addr : walk_rd_addr;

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ctx_done_valid <= 1'b0;
      rr_ctx_done       <= '0;
    end else begin
      rr_ctx_done_valid <= 1'b0;
      if ((state_q == ST_FINISH) && streams_quiet) begin
        rr_ctx_done_valid        <= 1'b1;
        rr_ctx_done.slot         <= job_q.slot;
        rr_ctx_done.dma_error    <= error_q;
        rr_ctx_done.dma_reason   <= reason_q;
        rr_ctx_done.harq_partial <= hout_started_q && error_q;
      end
    end
  end

endmodule
