// Rate recovery and HARQ combining.
//
// Three jobs can be in flight. The front job builds its column tables, issues
// its LLR and HARQ-in reads and then waits for the single rate-recovery buffer,
// while the back job deinterleaves that buffer into its code block region, once
// in every engine group of the block's size. The combine pass folds the LLRs
// (and HARQ-in) into the buffer and, when it is the only pass, streams HARQ-out
// as it goes, otherwise a separate pass reads the buffer out. As soon as the
// front job combines, the next job is taken and issues its LLR reads. A
// duo-binary job stores its stream in the buffer instead, and its deinterleave
// adds the punctured zeros. A job is reported after its last buffer write and
// the responses of its HARQ-out writes. An aborted job stops issuing and
// writing, lets its open reads and writes finish and is reported in its turn.
module mct_rate_recovery
  import mct_pkg::*;
#(
    parameter int unsigned NumSiso  = 16,
    parameter int unsigned AxiDataW = 256
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the context unit
    input  logic                      ctx_rr_job_valid,
    output logic                      rr_ctx_job_ready,
    input  rr_job_t                   ctx_rr_job,
    input  logic       [JobSlots-1:0] ctx_rr_abort,
    output logic                      rr_ctx_done_valid,
    output rr_result_t                rr_ctx_done,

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
  localparam int unsigned PeriodW = $clog2(DbPeriodMax);
  localparam int unsigned RowCouples = SubblockCols / 2;
  localparam int unsigned RowCouplesW = $clog2(RowCouples);
  localparam int unsigned SisoW = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int unsigned SegmentSiso = (NumSiso > 1) ? NumSiso / pack_segments(NumSiso) : 1;

  // G - 1 for G = (S/Q) << group_log, held to the whole array
  function automatic logic [SisoW-1:0] group_mask_of(input logic [GroupLogW-1:0] group_log);
    int unsigned size;
    size = SegmentSiso << group_log;
    if (size > NumSiso) begin
      size = NumSiso;
    end
    return SisoW'(size - 1);
  endfunction

  // What the deinterleave pass keeps while the next job sets up
  typedef struct packed {
    logic [JobSlotW-1:0] slot;
    logic [RowsW-1:0] rows;
    logic [4:0] nd;
    logic [KW-1:0] k;
    logic [KW-1:0] filler;
    logic [LaneCountW-1:0] p;
    logic [SisoW-1:0] group_mask;
    logic [KW-1:0] m;
    logic [CbAddrW-1:0] cb_base;
    logic [Cols-1:0][BufAddrW-1:0] word_init;
    logic [Cols-1:0][4:0] tau;
    logic db;
    logic [1:0][DbPeriodMax-1:0] db_pattern;
    logic [1:0][PeriodW-1:0] db_period;
    logic [1:0][4:0] db_offset;
  } deint_cfg_t;

  // Front job
  /* verilator lint_off UNUSEDSIGNAL */
  // rv is already folded into k0 by the context unit, and the sequencer reads k0 and colperm
  rr_job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic front_db;
  logic front_load;
  logic [NcbW-1:0] kpi;
  logic [NcbW-1:0] kw;
  logic [4:0] nd;
  logic [NcbW-1:0] k0;
  logic k0_region;
  logic stream;
  logic combine;
  logic harq_out;
  logic [BeatCountW-1:0] kw_beats;
  logic [BeatCountW-1:0] k0_beat;
  logic k0_partial;
  logic [Cols-1:0][BufAddrW-1:0] word_init;
  logic [Cols-1:0][4:0] tau;
  logic [Cols-1:0][RowsW-1:0] null_rows;
  logic [Cols-1:0] v2_first_null;
  logic [Cols-1:0] v2_last_null;
  logic [4:0] k0_col;
  logic [NcbW-1:0] k0_col_start;
  logic error;
  logic [7:0] reason;
  logic aborted;
  logic halt;

  // Pass control
  logic llr_start;
  logic [AddrW-1:0] llr_addr;
  logic [EW-1:0] llr_e;
  logic llr_next;
  logic llr_stop;
  logic llr_issuing;
  logic next_halt;
  logic walk_start;
  logic hout_start;
  logic hin_start;
  logic hout_stream_start;
  logic walk_done;
  logic lte_walk_done;
  logic fill_done;
  logic hout_done;
  logic walk_kill;
  logic streams_quiet;
  logic handoff;
  logic front_hout_error;
  logic buffer_busy_q;

  // Back job: deinterleave and report
  logic back_valid_q;
  logic back_busy_q;
  deint_cfg_t back_cfg_q;
  logic back_error_q;
  logic [7:0] back_reason_q;
  logic back_hout_started_q;
  logic back_hout_finished_q;
  logic back_aborted_q;
  logic back_abort;
  logic hout_back_q;
  logic deint_start_q;
  logic deint_reading;
  logic deint_done;
  logic report;

  // DMA streams
  logic llr_error;
  logic llr_error_next;
  logic [7:0] llr_reason;
  logic hin_error;
  logic [7:0] hin_reason;
  logic reads_quiet;
  logic llr_valid;
  logic llr_ready;
  logic walk_llr_ready;
  logic fill_llr_ready;
  logic [AxiDataW-1:0] llr_data;
  logic hin_valid;
  logic hin_ready;
  logic [AxiDataW-1:0] hin_data;
  logic hout_stop;
  logic hout_issuing;
  logic hout_quiet;
  logic hout_req_fire;
  logic [BeatCountW-1:0] hout_taken;
  logic hout_started;
  logic hout_finished;
  logic hout_error;
  logic [7:0] hout_reason;
  logic hout_beat_valid;
  logic hout_beat_ready;
  logic [AxiDataW-1:0] hout_beat_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beat counts come from the request side, so the last flags go unused
  logic llr_last_unused;
  logic hin_last_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer ports
  logic [2:0][Cols-1:0] walk_rd_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] walk_rd_addr;
  logic [2:0][Cols-1:0] deint_rd_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] deint_rd_addr;
  logic [2:0][Cols-1:0] buf_wr_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] buf_wr_addr;
  logic [2:0][Cols-1:0][SoftW-1:0] buf_wr_data;
  logic [2:0][Cols-1:0] walk_wr_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] walk_wr_addr;
  logic [2:0][Cols-1:0][SoftW-1:0] walk_wr_data;
  logic [2:0][Cols-1:0] fill_wr_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] fill_wr_addr;
  logic [2:0][Cols-1:0][SoftW-1:0] fill_wr_data;
  logic [2:0][Cols-1:0][SoftW-1:0] buf_rd_data;
  logic [2:0][Cols-1:0] buf_rd_en;
  logic [2:0][Cols-1:0][BufAddrW-1:0] buf_rd_addr;

  assign llr_last_unused = dma_rr_llr_last;
  assign hin_last_unused = dma_rr_hin_last;

  // Front job sequence and column tables
  mct_rr_job_seq #(
      .AxiDataW  (AxiDataW),
      .BufAddrW  (BufAddrW),
      .BeatCountW(BeatCountW)
  ) u_job_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_rr_job_valid (ctx_rr_job_valid),
      .rr_ctx_job_ready (rr_ctx_job_ready),
      .ctx_rr_job       (ctx_rr_job),
      .ctx_rr_abort     (ctx_rr_abort),
      .front_load       (front_load),
      .job              (job),
      .db               (front_db),
      .kpi              (kpi),
      .kw               (kw),
      .nd               (nd),
      .k0               (k0),
      .k0_region        (k0_region),
      .hout_stream      (stream),
      .combine          (combine),
      .harq_out         (harq_out),
      .kw_beats         (kw_beats),
      .k0_beat          (k0_beat),
      .k0_partial       (k0_partial),
      .word_init        (word_init),
      .tau              (tau),
      .null_rows        (null_rows),
      .v2_first_null    (v2_first_null),
      .v2_last_null     (v2_last_null),
      .k0_col           (k0_col),
      .k0_col_start     (k0_col_start),
      .buffer_busy      (buffer_busy_q),
      .hout_back        (hout_back_q),
      .back_valid       (back_valid_q),
      .walk_done        (walk_done),
      .hout_done        (hout_done),
      .hout_taken       (hout_taken),
      .streams_quiet    (streams_quiet),
      .llr_issuing      (llr_issuing),
      .llr_start        (llr_start),
      .llr_addr         (llr_addr),
      .llr_e            (llr_e),
      .llr_next         (llr_next),
      .llr_stop         (llr_stop),
      .walk_start       (walk_start),
      .hout_start       (hout_start),
      .hin_start        (hin_start),
      .hout_stream_start(hout_stream_start),
      .walk_kill        (walk_kill),
      .handoff          (handoff),
      .llr_error        (llr_error),
      .llr_error_next   (llr_error_next),
      .llr_reason       (llr_reason),
      .hin_error        (hin_error),
      .hin_reason       (hin_reason),
      .hout_error       (hout_error),
      .hout_reason      (hout_reason),
      .error            (error),
      .reason           (reason),
      .aborted          (aborted),
      .halt             (halt),
      .next_halt        (next_halt)
  );

  // Nothing requested is still on its way, in either direction
  assign streams_quiet = reads_quiet && hout_quiet;

  // LLR and HARQ-in reads
  mct_rr_fetch #(
      .AxiDataW  (AxiDataW),
      .BeatCountW(BeatCountW)
  ) u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .front_load          (front_load),
      .stop                (halt),
      .next_stop           (next_halt),
      .llr_stop            (llr_stop),
      .llr_next            (llr_next),
      .llr_addr            (llr_addr),
      .e                   (llr_e),
      .hin_addr            (job.harq_in_addr),
      .kw_beats            (kw_beats),
      .k0_beat             (k0_beat),
      .k0_partial          (k0_partial),
      .hout_back           (hout_back_q),
      .llr_start           (llr_start),
      .hin_start           (hin_start),
      .rr_dma_llr_req_valid(rr_dma_llr_req_valid),
      .dma_rr_llr_req_ready(dma_rr_llr_req_ready),
      .rr_dma_llr_req_addr (rr_dma_llr_req_addr),
      .rr_dma_llr_req_beats(rr_dma_llr_req_beats),
      .dma_rr_llr_valid    (dma_rr_llr_valid),
      .rr_dma_llr_ready    (rr_dma_llr_ready),
      .dma_rr_llr_data     (dma_rr_llr_data),
      .dma_rr_llr_resp     (dma_rr_llr_resp),
      .rr_dma_hin_req_valid(rr_dma_hin_req_valid),
      .dma_rr_hin_req_ready(dma_rr_hin_req_ready),
      .rr_dma_hin_req_addr (rr_dma_hin_req_addr),
      .rr_dma_hin_req_beats(rr_dma_hin_req_beats),
      .dma_rr_hin_valid    (dma_rr_hin_valid),
      .rr_dma_hin_ready    (rr_dma_hin_ready),
      .dma_rr_hin_data     (dma_rr_hin_data),
      .dma_rr_hin_resp     (dma_rr_hin_resp),
      .llr_valid           (llr_valid),
      .llr_ready           (llr_ready),
      .llr_data            (llr_data),
      .hin_valid           (hin_valid),
      .hin_ready           (hin_ready),
      .hin_data            (hin_data),
      .llr_issuing         (llr_issuing),
      .reads_quiet         (reads_quiet),
      .llr_error           (llr_error),
      .llr_error_next      (llr_error_next),
      .llr_reason          (llr_reason),
      .hin_error           (hin_error),
      .hin_reason          (hin_reason)
  );

  // HARQ-out writes, owned by the back job while its writes are open
  assign hout_stop = hout_back_q ? (back_error_q || back_aborted_q) : halt;

  mct_rr_hout_write #(
      .AxiDataW  (AxiDataW),
      .BeatCountW(BeatCountW)
  ) u_hout_write (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (hout_stream_start),
      .stop                 (hout_stop),
      .stream               (stream),
      .addr                 (job.harq_out_addr),
      .kw_beats             (kw_beats),
      .k0_beat              (k0_beat),
      .k0_partial           (k0_partial),
      .k0_lane              (k0[LaneW-1:0]),
      .front_load           (front_load),
      .hout_back            (hout_back_q),
      .beat_valid           (hout_beat_valid),
      .beat_ready           (hout_beat_ready),
      .beat_data            (hout_beat_data),
      .rr_dma_hout_req_valid(rr_dma_hout_req_valid),
      .dma_rr_hout_req_ready(dma_rr_hout_req_ready),
      .rr_dma_hout_req_addr (rr_dma_hout_req_addr),
      .rr_dma_hout_req_beats(rr_dma_hout_req_beats),
      .rr_dma_hout_valid    (rr_dma_hout_valid),
      .dma_rr_hout_ready    (dma_rr_hout_ready),
      .rr_dma_hout_data     (rr_dma_hout_data),
      .rr_dma_hout_strb     (rr_dma_hout_strb),
      .rr_dma_hout_last     (rr_dma_hout_last),
      .dma_rr_hout_rsp_valid(dma_rr_hout_rsp_valid),
      .dma_rr_hout_rsp_resp (dma_rr_hout_rsp_resp),
      .issuing              (hout_issuing),
      .quiet                (hout_quiet),
      .req_fire             (hout_req_fire),
      .taken                (hout_taken),
      .started              (hout_started),
      .finished             (hout_finished),
      .error                (hout_error),
      .reason               (hout_reason)
  );

  // Combine and HARQ-out passes of LTE jobs
  mct_rr_walk #(
      .AxiDataW(AxiDataW),
      .BufAddrW(BufAddrW)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_rows         (job.rows),
      .cfg_kpi          (kpi),
      .cfg_kw           (kw),
      .cfg_ncb          (job.ncb),
      .cfg_k0           (k0),
      .cfg_e            (job.e),
      .cfg_combine      (combine),
      .cfg_null_rows    (null_rows),
      .cfg_v2_first_null(v2_first_null),
      .cfg_v2_last_null (v2_last_null),
      .cfg_k0_col       (k0_col),
      .cfg_k0_col_start (k0_col_start),
      .cfg_k0_region    (k0_region),
      .cfg_hout_stream  (stream),
      .flush            (front_load),
      .walk_start       (walk_start && !front_db),
      .hout_start       (hout_start),
      .kill             (walk_kill),
      .walk_done        (lte_walk_done),
      .hout_done        (hout_done),
      .llr_valid        (llr_valid && !front_db),
      .llr_ready        (walk_llr_ready),
      .llr_data         (llr_data),
      .hin_valid        (hin_valid),
      .hin_ready        (hin_ready),
      .hin_data         (hin_data),
      .hout_valid       (hout_beat_valid),
      .hout_ready       (hout_beat_ready),
      .hout_data        (hout_beat_data),
      .buf_rd_en        (walk_rd_en),
      .buf_rd_addr      (walk_rd_addr),
      .buf_rd_data      (buf_rd_data),
      .buf_wr_en        (walk_wr_en),
      .buf_wr_addr      (walk_wr_addr),
      .buf_wr_data      (walk_wr_data)
  );

  // Stream store of duo-binary jobs
  mct_rr_db_fill #(
      .AxiDataW(AxiDataW),
      .BufAddrW(BufAddrW)
  ) u_db_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_n      (job.k),
      .cfg_y_kept (job.y_kept),
      .cfg_e      (job.e),
      .start      (walk_start && front_db),
      .kill       (walk_kill),
      .done       (fill_done),
      .llr_valid  (llr_valid && front_db),
      .llr_ready  (fill_llr_ready),
      .llr_data   (llr_data),
      .buf_wr_en  (fill_wr_en),
      .buf_wr_addr(fill_wr_addr),
      .buf_wr_data(fill_wr_data)
  );

  // The front job's code picks the pass
  assign walk_done = lte_walk_done || fill_done;
  assign llr_ready = front_db ? fill_llr_ready : walk_llr_ready;

  always_comb begin
    for (int array = 0; array < 3; array++) begin
      for (int bank = 0; bank < Cols; bank++) begin
        buf_wr_en[array][bank] = walk_wr_en[array][bank] || fill_wr_en[array][bank];
        buf_wr_addr[array][bank] = fill_wr_en[array][bank] ?
            fill_wr_addr[array][bank] : walk_wr_addr[array][bank];
        buf_wr_data[array][bank] = fill_wr_en[array][bank] ?
            fill_wr_data[array][bank] : walk_wr_data[array][bank];
      end
    end
  end

  // Hand-over to the back job. Its HARQ-out writes may still be open, and the
  // tables are copied because the next job rebuilds them during the deinterleave.
  // A HARQ-out error response in the hand-over cycle belongs to the front job but
  // reaches the sequencer's flag a cycle too late for the copy, so we take it here.
  assign front_hout_error = hout_error && !hout_back_q && !halt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_q         <= 1'b0;
      back_busy_q          <= 1'b0;
      back_error_q         <= 1'b0;
      back_reason_q        <= '0;
      back_hout_started_q  <= 1'b0;
      back_hout_finished_q <= 1'b0;
      back_aborted_q       <= 1'b0;
      hout_back_q          <= 1'b0;
      deint_start_q        <= 1'b0;
      buffer_busy_q        <= 1'b0;
    end else begin
      deint_start_q <= handoff && !error && !aborted;
      if (handoff) begin
        back_valid_q         <= 1'b1;
        back_busy_q          <= !error && !aborted;
        back_error_q         <= error || front_hout_error;
        back_reason_q        <= (front_hout_error && !error) ? hout_reason : reason;
        back_hout_started_q  <= hout_started || (hout_req_fire && !hout_back_q);
        back_hout_finished_q <= hout_finished;
        back_aborted_q       <= aborted;
        hout_back_q          <= harq_out && !hout_quiet;
      end else begin
        if (report) begin
          back_valid_q <= 1'b0;
        end
        if (deint_done || back_abort) begin
          back_busy_q <= 1'b0;
        end
        if (back_abort) begin
          back_aborted_q <= 1'b1;
        end
        if (hout_back_q && hout_error && !back_error_q && !back_aborted_q) begin
          back_error_q  <= 1'b1;
          back_reason_q <= hout_reason;
        end
        if (hout_back_q && hout_req_fire) begin
          back_hout_started_q <= 1'b1;
        end
        if (hout_back_q) begin
          back_hout_finished_q <= hout_finished;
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

  // A duo-binary couple takes the place of an LTE step pair, so the deinterleave
  // sees 2N steps in rows of 32 with sub-blocks of 2M steps.
  always_ff @(posedge clk) begin
    if (handoff) begin
      back_cfg_q.slot       <= job.slot;
      back_cfg_q.rows       <= job.rows;
      back_cfg_q.nd         <= nd;
      back_cfg_q.k          <= job.k;
      back_cfg_q.filler     <= job.filler;
      back_cfg_q.p          <= job.p;
      back_cfg_q.group_mask <= group_mask_of(job.group_log);
      back_cfg_q.m          <= job.m;
      back_cfg_q.cb_base    <= job.cb_base;
      back_cfg_q.word_init  <= word_init;
      back_cfg_q.tau        <= tau;
      back_cfg_q.db         <= front_db;
      back_cfg_q.db_pattern <= {job.w_pattern, job.y_pattern};
      back_cfg_q.db_period  <= {job.w_period, job.y_period};
      back_cfg_q.db_offset  <= {{job.k[3:0] + job.y_kept[3:0], 1'b0}, {job.k[3:0], 1'b0}};
      if (front_db) begin
        back_cfg_q.rows   <= RowsW'((job.k + KW'(RowCouples - 1)) >> RowCouplesW);
        back_cfg_q.nd     <= '0;
        back_cfg_q.k      <= job.k << 1;
        back_cfg_q.filler <= '0;
        back_cfg_q.m      <= job.m << 1;
      end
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
      .cfg_group_mask    (back_cfg_q.group_mask),
      .cfg_m             (back_cfg_q.m),
      .cfg_cb_base       (back_cfg_q.cb_base),
      .cfg_slot          (back_cfg_q.slot),
      .cfg_word_init     (back_cfg_q.word_init),
      .cfg_tau           (back_cfg_q.tau),
      .cfg_db            (back_cfg_q.db),
      .cfg_db_pattern    (back_cfg_q.db_pattern),
      .cfg_db_period     (back_cfg_q.db_period),
      .cfg_db_offset     (back_cfg_q.db_offset),
      .start             (deint_start_q),
      .abort             (back_abort),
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

  // The back job's slot level stops its deinterleave in the same cycle
  assign back_abort = back_valid_q && (back_aborted_q || ctx_rr_abort[back_cfg_q.slot]);

  // Job report. A job that was aborted before its HARQ-out stream finished is
  // flagged as partial, as is one with a DMA error after its first request.
  assign report = back_valid_q && !back_busy_q && !deint_start_q && !hout_back_q &&
                  !rr_ctx_done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ctx_done_valid <= 1'b0;
      rr_ctx_done       <= '0;
    end else begin
      rr_ctx_done_valid <= report;
      if (report) begin
        rr_ctx_done.slot <= back_cfg_q.slot;
        rr_ctx_done.aborted <= back_abort;
        rr_ctx_done.dma_error <= back_error_q;
        rr_ctx_done.dma_reason <= back_reason_q;
        rr_ctx_done.harq_partial <= back_hout_started_q &&
            (back_error_q || (back_abort && !back_hout_finished_q));
      end
    end
  end

endmodule
