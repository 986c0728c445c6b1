// Per-queue completion statistics. Every record written with an OKAY
// response is sorted into one status counter and adds its K, iterations and
// early stop to the decode sums. We register the sorted record first, so the
// wide adds start from flops. Software reads a snapshot that a QSTAT_CTRL
// write copies from the live counters.
module mct_regs_stats
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                done_valid,
    input logic [QueueIdW-1:0] done_queue,
    input cpl_t                done_record,

    input logic [NumQueues-1:0] snapshot,
    input logic [NumQueues-1:0] clear,

    input  logic [QueueIdW-1:0] read_queue,
    input  logic [         3:0] read_word,
    output logic [        31:0] read_data
);

  // Status counters in register order, QSTAT_OK at word 1
  localparam int unsigned CountOk = 0;
  localparam int unsigned CountCrcFail = 1;
  localparam int unsigned CountInvalid = 2;
  localparam int unsigned CountFetchError = 3;
  localparam int unsigned CountDmaError = 4;
  localparam int unsigned CountAborted = 5;
  localparam int unsigned CountFlushed = 6;
  localparam int unsigned NumCounts = 7;

  localparam logic [3:0] WordBitsLo = 4'd8;
  localparam logic [3:0] WordBitsHi = 4'd9;
  localparam logic [3:0] WordIterations = 4'd10;
  localparam logic [3:0] WordEarlyStop = 4'd11;

  localparam int unsigned BitsW = 48;
  localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  typedef struct packed {
    logic [NumCounts-1:0][31:0] count;
    logic [BitsW-1:0]           bits;
    logic [31:0]                iterations;
    logic [31:0]                early_stop;
  } stats_t;

  // Sorted record
  logic                   event_valid_q;
  logic   [ QueueIdW-1:0] event_queue_q;
  logic   [NumCounts-1:0] event_count_q;
  logic   [       KW-1:0] event_bits_q;
  logic   [    IterW-1:0] event_iterations_q;
  logic                   event_early_stop_q;

  logic   [NumCounts-1:0] count_select;
  logic                   decode;
  logic                   status_ok;

  stats_t                 live_q             [NumQueues];
  stats_t                 snap_q             [NumQueues];

  assign decode = !done_record.encode;
  assign status_ok = (done_record.status == CPL_OK);

  always_comb begin
    count_select = '0;
    case (done_record.status)
      CPL_OK: begin
        if (done_record.crc_checked && !done_record.crc_pass) begin
          count_select[CountCrcFail] = 1'b1;
        end else begin
          count_select[CountOk] = 1'b1;
        end
      end
      CPL_INVALID:   count_select[CountInvalid] = 1'b1;
      CPL_FETCH_ERR: count_select[CountFetchError] = 1'b1;
      CPL_DMA_ERROR: count_select[CountDmaError] = 1'b1;
      CPL_ABORTED:   count_select[CountAborted] = 1'b1;
      CPL_FLUSHED:   count_select[CountFlushed] = 1'b1;
      default:       ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q      <= 1'b0;
      event_queue_q      <= '0;
      event_count_q      <= '0;
      event_bits_q       <= '0;
      event_iterations_q <= '0;
      event_early_stop_q <= 1'b0;
    end else begin
      event_valid_q <= done_valid;
      if (done_valid) begin
        event_queue_q      <= done_queue;
        event_count_q      <= count_select;
        event_bits_q       <= (decode && status_ok) ? done_record.k : '0;
        event_iterations_q <= decode ? done_record.iterations : '0;
        event_early_stop_q <= decode && done_record.early_stop;
      end
    end
  end

  // Live counters and snapshots. The status counters of a queue are
  // exclusive, so they share one incrementer. A clear restarts from the
  // record of the same cycle, which the snapshot taken with it does not hold.
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic          hit;
    logic   [31:0] status_count;
    logic   [31:0] status_next;
    stats_t        base;

    assign hit  = event_valid_q && (event_queue_q == QueueIdW'(q));
    assign base = clear[q] ? '0 : live_q[q];

    always_comb begin
      status_count = '0;
      for (int c = 0; c < NumCounts; c++) begin
        if (event_count_q[c]) begin
          status_count = status_count | base.count[c];
        end
      end
    end

    assign status_next = status_count + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[q] <= '0;
        snap_q[q] <= '0;
      end else begin
        if (snapshot[q]) begin
          snap_q[q] <= live_q[q];
        end
        if (hit || clear[q]) begin
          live_q[q] <= base;
          if (hit) begin
            for (int c = 0; c < NumCounts; c++) begin
              if (event_count_q[c]) begin
                live_q[q].count[c] <= status_next;
              end
            end
            live_q[q].bits <= base.bits + BitsW'(event_bits_q);
            live_q[q].iterations <= base.iterations + 32'(event_iterations_q);
            live_q[q].early_stop <= base.early_stop + 32'(event_early_stop_q);
          end
        end
      end
    end
  end

  // Snapshot read
  always_comb begin
    stats_t snap;
    snap = snap_q[read_queue[QueueSelW-1:0]];
    case (read_word)
      WordBitsLo:     read_data = snap.bits[31:0];
      WordBitsHi:     read_data = 32'(snap.bits[BitsW-1:32]);
      WordIterations: read_data = snap.iterations;
      WordEarlyStop:  read_data = snap.early_stop;
      default: begin
        read_data = '0;
        if ((read_word != '0) && (read_word <= 4'(NumCounts))) begin
          read_data = snap.count[read_word-1'b1];
        end
      end
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the counted fields of the record are looked at
  logic unused_record;
  assign unused_record = ^{done_record, read_queue};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
