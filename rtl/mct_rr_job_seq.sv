// Job sequencer of rate recovery.
//
// A front job is captured, its derived sizes are computed in one cycle and its
// column tables are built four columns per cycle. It then waits for the buffer,
// combines and, when HARQ-out cannot stream, reads the buffer out before it is
// handed to the deinterleave. Once it combines, the next job is taken into a
// second stage and issues its LLR reads, so their latency is hidden behind the
// combine pass. A duo-binary job skips the tables and HARQ and stores its
// stream in the buffer instead of combining. The first DMA error and the abort
// of each job are kept here, and either one sends the job through the drain
// state.
module mct_rr_job_seq
  import mct_pkg::*;
#(
    parameter int unsigned AxiDataW   = 256,
    parameter int unsigned BufAddrW   = 8,
    parameter int unsigned BeatCountW = EW - 3
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the context unit
    input  logic                   ctx_rr_job_valid,
    output logic                   rr_ctx_job_ready,
    input  rr_job_t                ctx_rr_job,
    input  logic    [JobSlots-1:0] ctx_rr_abort,
    output logic                   front_load,

    // Job values
    output rr_job_t                  job,
    output logic                     db,
    output logic    [      NcbW-1:0] kpi,
    output logic    [      NcbW-1:0] kw,
    output logic    [           4:0] nd,
    output logic    [      NcbW-1:0] k0,
    output logic                     k0_region,
    output logic                     hout_stream,
    output logic                     combine,
    output logic                     harq_out,
    output logic    [BeatCountW-1:0] kw_beats,
    output logic    [BeatCountW-1:0] k0_beat,
    output logic                     k0_partial,

    // Column tables
    output logic [SubblockCols-1:0][BufAddrW-1:0] word_init,
    output logic [SubblockCols-1:0][         4:0] tau,
    output logic [SubblockCols-1:0][   RowsW-1:0] null_rows,
    output logic [SubblockCols-1:0]               v2_first_null,
    output logic [SubblockCols-1:0]               v2_last_null,
    output logic [             4:0]               k0_col,
    output logic [        NcbW-1:0]               k0_col_start,

    // Pass control
    input  logic                  buffer_busy,
    input  logic                  hout_back,
    input  logic                  back_valid,
    input  logic                  walk_done,
    input  logic                  hout_done,
    input  logic [BeatCountW-1:0] hout_taken,
    input  logic                  streams_quiet,
    input  logic                  llr_issuing,
    output logic                  llr_start,
    output logic [     AddrW-1:0] llr_addr,
    output logic [        EW-1:0] llr_e,
    output logic                  llr_next,
    output logic                  llr_stop,
    output logic                  walk_start,
    output logic                  hout_start,
    output logic                  hin_start,
    output logic                  hout_stream_start,
    output logic                  walk_kill,
    output logic                  handoff,

    // DMA errors
    input  logic       llr_error,
    input  logic       llr_error_next,
    input  logic [7:0] llr_reason,
    input  logic       hin_error,
    input  logic [7:0] hin_reason,
    input  logic       hout_error,
    input  logic [7:0] hout_reason,
    output logic       error,
    output logic [7:0] reason,
    output logic       aborted,
    output logic       halt,
    output logic       next_halt
);

  localparam int unsigned Lanes = AxiDataW / 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Cols = SubblockCols;
  localparam int unsigned SetupW = 4;
  localparam int unsigned SetupCols = 4;
  localparam int unsigned SetupSteps = Cols / SetupCols;
  localparam int unsigned LiveW = EW + 1;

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

  state_e state_q;
  logic job_accept;
  logic front_take;
  logic next_take;
  logic next_open;
  rr_job_t job_q;
  logic llr_started_q;
  logic llr_front_start;
  logic error_q;
  logic [7:0] reason_q;
  logic aborted_q;
  logic abort_now;
  logic halted;
  logic hout_pass;
  logic hout_pass_done_q;
  logic db_q;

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

  // Column tables
  logic [SetupW-1:0] setup_col_q;
  logic [KW-1:0] acc_rows_q;
  logic [KW-1:0] acc_stride_q;
  logic [SetupCols-1:0][KW-1:0] col_rows_q;
  logic [SetupCols-1:0][KW-1:0] col_stride_q;
  logic [Cols-1:0][BufAddrW-1:0] word_init_q;
  logic [Cols-1:0][4:0] tau_q;
  logic [Cols-1:0][RowsW-1:0] null_rows_q;
  logic [Cols-1:0] v2_first_q;
  logic [Cols-1:0] v2_last_q;
  logic [4:0] k0_col_q;
  logic [NcbW-1:0] k0_col_start_q;
  logic setup_last;

  // Next job
  logic next_valid_q;
  rr_job_t next_job_q;
  logic next_db_q;
  logic next_llr_started_q;
  logic next_aborted_q;
  logic next_abort_now;
  logic next_error_q;
  logic [7:0] next_reason_q;
  logic next_error_now;
  logic [7:0] next_reason_now;
  logic llr_next_start;

  // A job goes straight to the front stage when it is idle, and otherwise waits in
  // the next stage from the start of the front job's combine pass
  assign next_open = (state_q == ST_WALK) || (state_q == ST_HOUT) || (state_q == ST_DRAIN) ||
                     ((state_q == ST_PASS) && back_valid);
  assign rr_ctx_job_ready = (state_q == ST_IDLE) || (next_open && !next_valid_q);
  assign job_accept = ctx_rr_job_valid && rr_ctx_job_ready;
  assign front_take = job_accept && (state_q == ST_IDLE);
  assign next_take = job_accept && (state_q != ST_IDLE);
  assign front_load = front_take || (handoff && next_valid_q);
  assign rows_odd = job_q.rows | RowsW'(1);
  assign combine = !db_q && (job_q.harq == HARQ_COMBINE);
  assign harq_out = !db_q && ((job_q.harq == HARQ_STORE) || (job_q.harq == HARQ_COMBINE));
  assign hout_pass = harq_out && !stream_q;
  assign kw_beats = BeatCountW'(kw_q >> LaneW);
  assign k0_beat = BeatCountW'(k0_q >> LaneW);
  assign k0_partial = (k0_q[LaneW-1:0] != '0);

  // Outputs
  assign job = job_q;
  assign db = db_q;
  assign kpi = kpi_q;
  assign kw = kw_q;
  assign nd = nd_q;
  assign k0 = k0_q;
  assign k0_region = k0_region_q;
  assign hout_stream = stream_q;
  assign word_init = word_init_q;
  assign tau = tau_q;
  assign null_rows = null_rows_q;
  assign v2_first_null = v2_first_q;
  assign v2_last_null = v2_last_q;
  assign k0_col = k0_col_q;
  assign k0_col_start = k0_col_start_q;
  assign error = error_q;
  assign reason = reason_q;
  assign aborted = abort_now;
  assign halt = halted;

  // Job sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (front_take) begin
            state_q <= ST_PREP;
          end
        end
        ST_PREP: begin
          state_q <= db_q ? ST_WAIT : ST_SETUP;
        end
        ST_SETUP: begin
          if (halted) begin
            state_q <= ST_DRAIN;
          end else if (setup_last) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (halted) begin
            state_q <= ST_DRAIN;
          end else if (!buffer_busy && !hout_back) begin
            state_q <= ST_WALK;
          end
        end
        ST_WALK: begin
          if (halted) begin
            state_q <= ST_DRAIN;
          end else if (walk_done) begin
            state_q <= hout_pass ? ST_HOUT : ST_PASS;
          end
        end
        ST_HOUT: begin
          if (halted) begin
            state_q <= ST_DRAIN;
          end else if (hout_pass_done_q && (hout_taken == kw_beats)) begin
            state_q <= ST_PASS;
          end
        end
        ST_DRAIN: begin
          if (streams_quiet) begin
            state_q <= ST_PASS;
          end
        end
        ST_PASS: begin
          if (!back_valid) begin
            state_q <= next_valid_q ? ST_PREP : ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Abort. The level of the job's slot stops new passes and requests at once, and
  // the registered flag takes the job through the drain like an error.
  assign abort_now = aborted_q || ((state_q != ST_IDLE) && ctx_rr_abort[job_q.slot]);
  assign halted = error_q || aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (front_load) begin
      aborted_q <= front_take ? 1'b0 : next_abort_now;
    end else if (abort_now) begin
      aborted_q <= 1'b1;
    end
  end

  // LLR reads. The request generator serves one job at a time, so the next job starts
  // once the front job has issued all of its requests. A job that comes to the front
  // with its reads out does not start them again.
  assign llr_front_start = (state_q == ST_PREP) && !llr_started_q && !abort_now;
  assign llr_next_start = next_valid_q && !next_llr_started_q && !next_abort_now && !llr_issuing;
  assign llr_start = llr_front_start || llr_next_start;
  assign llr_addr = llr_next_start ? next_job_q.llr_addr : job_q.llr_addr;
  assign llr_e = llr_next_start ? next_job_q.e : job_q.e;
  assign llr_next = next_valid_q && next_llr_started_q;
  assign llr_stop = llr_next ? next_halt : halted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_started_q <= 1'b0;
    end else if (front_load) begin
      llr_started_q <= !front_take && (next_llr_started_q || llr_next_start);
    end else if (llr_front_start) begin
      llr_started_q <= 1'b1;
    end
  end

  // The walk also waits for the back job's HARQ-out, which shares its beat FIFO
  assign walk_start = (state_q == ST_WAIT) && !buffer_busy && !hout_back && !error_q && !abort_now;
  assign hout_start = (state_q == ST_WALK) && walk_done && hout_pass && !error_q && !abort_now;
  assign hin_start = (state_q == ST_SETUP) && (setup_col_q == SetupW'(1)) && combine && !abort_now;
  assign hout_stream_start = (walk_start && stream_q) || hout_start;
  assign handoff = (state_q == ST_PASS) && !back_valid;

  // The walk belongs to the front job only while it combines or reads out
  assign walk_kill = halted && ((state_q == ST_WALK) || (state_q == ST_HOUT));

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
    if (front_take) begin
      job_q <= ctx_rr_job;
    end else if (front_load) begin
      job_q <= next_job_q;
    end
    if (next_take) begin
      next_job_q <= ctx_rr_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_q      <= 1'b0;
      next_db_q <= 1'b0;
    end else begin
      if (front_take) begin
        db_q <= (ctx_rr_job.code == CODE_DB);
      end else if (front_load) begin
        db_q <= next_db_q;
      end
      if (next_take) begin
        next_db_q <= (ctx_rr_job.code == CODE_DB);
      end
    end
  end

  // Next stage. Its abort level and the errors of its own read data are kept until
  // the job comes to the front.
  assign next_abort_now = next_aborted_q || (next_valid_q && ctx_rr_abort[next_job_q.slot]);
  assign next_halt = next_error_q || next_aborted_q;
  assign next_error_now = next_error_q || (!next_halt && llr_error_next);
  assign next_reason_now = next_error_q ? next_reason_q : llr_reason;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q       <= 1'b0;
      next_llr_started_q <= 1'b0;
      next_aborted_q     <= 1'b0;
      next_error_q       <= 1'b0;
      next_reason_q      <= '0;
    end else if (next_take) begin
      next_valid_q       <= 1'b1;
      next_llr_started_q <= 1'b0;
      next_aborted_q     <= 1'b0;
      next_error_q       <= 1'b0;
      next_reason_q      <= '0;
    end else if (front_load) begin
      next_valid_q <= 1'b0;
    end else if (next_valid_q) begin
      if (llr_next_start) begin
        next_llr_started_q <= 1'b1;
      end
      if (next_abort_now) begin
        next_aborted_q <= 1'b1;
      end
      if (!next_halt && llr_error_next) begin
        next_error_q  <= 1'b1;
        next_reason_q <= llr_reason;
      end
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

  // Column tables, four columns per cycle; the first cycle only loads the k0 index.
  // Column 4i + j starts at row 4i·R + j·R of its array and at address 4i·R' + j·R'.
  assign setup_last = (state_q == ST_SETUP) && (setup_col_q == SetupW'(SetupSteps));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_col_q    <= '0;
      acc_rows_q     <= '0;
      acc_stride_q   <= '0;
      col_rows_q     <= '0;
      col_stride_q   <= '0;
      k0_col_q       <= '0;
      k0_col_start_q <= '0;
    end else if (state_q == ST_PREP) begin
      setup_col_q  <= '0;
      acc_rows_q   <= '0;
      acc_stride_q <= '0;
      for (int part = 0; part < SetupCols; part++) begin
        col_rows_q[part]   <= KW'(job_q.rows) * KW'(part);
        col_stride_q[part] <= KW'(rows_odd) * KW'(part);
      end
    end else if (state_q == ST_SETUP && setup_col_q == '0) begin
      setup_col_q <= 1;
    end else if (state_q == ST_SETUP) begin
      setup_col_q  <= setup_col_q + 1'b1;
      acc_rows_q   <= acc_rows_q + (KW'(job_q.rows) << 2);
      acc_stride_q <= acc_stride_q + (KW'(rows_odd) << 2);
      for (int part = 0; part < SetupCols; part++) begin
        logic [NcbW-1:0] first_row;
        first_row = NcbW'(acc_rows_q + col_rows_q[part]);
        if ((first_row <= k0_index_q) && (k0_index_q < first_row + NcbW'(job_q.rows))) begin
          k0_col_q <= 5'({setup_col_q - 1'b1, 2'(part)});
          k0_col_start_q <= k0_region_q ? kpi_q + (first_row << 1) : first_row;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP && setup_col_q != '0) begin
      for (int part = 0; part < SetupCols; part++) begin
        logic [4:0] col;
        logic [4:0] perm;
        logic [KW-1:0] stride;
        logic [KW:0] null_span;
        col = 5'({setup_col_q - 1'b1, 2'(part)});
        perm = job_q.colperm[col];
        stride = acc_stride_q + col_stride_q[part];
        word_init_q[stride[4:0]] <= BufAddrW'(stride >> 5);
        tau_q[perm] <= stride[4:0];
        // Rows of this column that hold nulls or fillers in v0 and v1
        null_span = (KW + 1)'(nd_q) + (KW + 1)'(job_q.filler) - (KW + 1)'(perm);
        null_rows_q[col] <= null_span[KW] ? '0 : RowsW'((null_span + (KW + 1)'(31)) >> 5);
        v2_first_q[col]  <= (6'(perm) + 6'd1) < 6'(nd_q);
        v2_last_q[col]   <= (perm == 5'd31);
      end
    end
  end

  // Error capture, up to the abort. HARQ-out responses belong to the back job while
  // it still has writes open, because the front job starts its own only after those.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q  <= 1'b0;
      reason_q <= '0;
    end else if (front_load) begin
      error_q  <= !front_take && next_error_now;
      reason_q <= front_take ? '0 : next_reason_now;
    end else if (!error_q && !aborted_q) begin
      if (llr_error) begin
        error_q  <= 1'b1;
        reason_q <= llr_reason;
      end else if (hin_error) begin
        error_q  <= 1'b1;
        reason_q <= hin_reason;
      end else if (hout_error && !hout_back) begin
        error_q  <= 1'b1;
        reason_q <= hout_reason;
      end
    end
  end

endmodule
