// Per-queue completion statistics with one shared set of adders. While a
// record is sorted we fetch the live counters of its queue, and in the next
// cycle the adders update them and write them back. A record that follows one
// of the same queue takes the sum being written instead of the counters.
// Software reads a snapshot that a QSTAT_CTRL write copies from the live
// counters.
module mct_regs_stats
  import mct_pkg::*;
#(
    parameter int unsigned NumQueues = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                 done_valid,
    input logic  [QueueIdW-1:0] done_queue,
    input cpl_t                 done_record,
    input code_e                done_code,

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
  localparam int unsigned NumCounts = QstatCounts;

  localparam logic [3:0] WordBitsLo = 4'd8;
  localparam logic [3:0] WordBitsHi = 4'd9;
  localparam logic [3:0] WordIterations = 4'd10;
  localparam logic [3:0] WordEarlyStop = 4'd11;

  localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned DecodedBitsW = KW + 1;

  logic          [   NumCounts-1:0] count_select;
  logic                             decode;
  logic                             status_ok;
  logic          [DecodedBitsW-1:0] decoded_bits;

  // Fetch stage
  logic          [   QueueSelW-1:0] fetch_queue;
  qstat_t                           fetch_live;
  logic          [            31:0] fetch_count;
  logic                             fetch_clear;
  logic                             fetch_follows;
  qstat_update_t                    fetch_base;

  // Update stage
  logic                             update_valid_q;
  logic          [   QueueSelW-1:0] update_queue_q;
  logic          [   NumCounts-1:0] update_count_q;
  logic          [DecodedBitsW-1:0] update_bits_q;
  logic          [       IterW-1:0] update_iterations_q;
  logic                             update_early_stop_q;
  qstat_update_t                    update_base_q;
  qstat_update_t                    update_operand;
  qstat_update_t                    update_sum;

  qstat_t                           live_q              [NumQueues];
  qstat_t                           snap_q              [NumQueues];

  // Sort the record
  assign decode = !done_record.encode;
  assign status_ok = (done_record.status == CPL_OK);

  // A duo-binary record holds N couples in its k field
  assign decoded_bits = (done_code == CODE_DB) ? {done_record.k, 1'b0} : {1'b0, done_record.k};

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

  // Fetch the counters of the record's queue
  assign fetch_queue = done_queue[QueueSelW-1:0];
  assign fetch_live = live_q[fetch_queue];
  assign fetch_clear = clear[fetch_queue];
  assign fetch_follows = update_valid_q && (update_queue_q == fetch_queue);

  always_comb begin
    fetch_count = '0;
    for (int c = 0; c < NumCounts; c++) begin
      if (count_select[c]) begin
        fetch_count = fetch_count | fetch_live.count[c];
      end
    end
  end

  // The counters of a queue that the update stage writes in this cycle are
  // one record behind, so we forward its sum. That sum already allows for a
  // clear in this cycle. The status counters it leaves alone are either
  // unchanged or cleared.
  always_comb begin
    fetch_base.count      = fetch_count;
    fetch_base.bits       = fetch_live.bits;
    fetch_base.iterations = fetch_live.iterations;
    fetch_base.early_stop = fetch_live.early_stop;
    if (fetch_clear) begin
      fetch_base = '0;
    end
    if (fetch_follows) begin
      fetch_base.bits       = update_sum.bits;
      fetch_base.iterations = update_sum.iterations;
      fetch_base.early_stop = update_sum.early_stop;
      if (update_count_q == count_select) begin
        fetch_base.count = update_sum.count;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q      <= 1'b0;
      update_queue_q      <= '0;
      update_count_q      <= '0;
      update_bits_q       <= '0;
      update_iterations_q <= '0;
      update_early_stop_q <= 1'b0;
      update_base_q       <= '0;
    end else begin
      update_valid_q <= done_valid;
      if (done_valid) begin
        update_queue_q      <= fetch_queue;
        update_count_q      <= count_select;
        update_bits_q       <= (decode && status_ok) ? decoded_bits : '0;
        update_iterations_q <= decode ? done_record.iterations : '0;
        update_early_stop_q <= decode && done_record.early_stop;
        update_base_q       <= fetch_base;
      end
    end
  end

  // Shared adders. A clear in this cycle restarts the queue from this
  // record, which the snapshot taken with the clear does not hold.
  assign update_operand = clear[update_queue_q] ? '0 : update_base_q;
  assign update_sum.count = update_operand.count + 1'b1;
  assign update_sum.bits = update_operand.bits + QstatBitsW'(update_bits_q);
  assign update_sum.iterations = update_operand.iterations + 32'(update_iterations_q);
  assign update_sum.early_stop = update_operand.early_stop + 32'(update_early_stop_q);

  // Live counters and snapshots. A write gives the sum or, for a clear
  // without a record, zero.
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic                 hit;
    logic [NumCounts-1:0] count_write;

    assign hit = update_valid_q && (update_queue_q == QueueSelW'(q));
    assign count_write = hit ? update_count_q : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[q] <= '0;
        snap_q[q] <= '0;
      end else begin
        if (snapshot[q]) begin
          snap_q[q] <= live_q[q];
        end
        for (int c = 0; c < NumCounts; c++) begin
          if (count_write[c] || clear[q]) begin
            live_q[q].count[c] <= count_write[c] ? update_sum.count : '0;
          end
        end
        if (hit || clear[q]) begin
          live_q[q].bits       <= hit ? update_sum.bits : '0;
          live_q[q].iterations <= hit ? update_sum.iterations : '0;
          live_q[q].early_stop <= hit ? update_sum.early_stop : '0;
        end
      end
    end
  end

  // Snapshot read
  always_comb begin
    qstat_t snap;
    snap = snap_q[read_queue[QueueSelW-1:0]];
    case (read_word)
      WordBitsLo:     read_data = snap.bits[31:0];
      WordBitsHi:     read_data = 32'(snap.bits[QstatBitsW-1:32]);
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
  assign unused_record = ^{done_record, done_queue, read_queue};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
