// Operand and record count checks of the shared statistics adders
module mct_regs_stats_checker
  import mct_pkg::*;
#(
    parameter  int unsigned NumQueues = 8,
    localparam int unsigned QueueSelW = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            done_valid,
    input cpl_t                            done_record,
    input code_e                           done_code,
    input logic          [   QueueIdW-1:0] done_queue,
    input logic          [  NumQueues-1:0] clear,
    input logic                            update_valid_q,
    input logic          [  QueueSelW-1:0] update_queue_q,
    input logic          [QstatCounts-1:0] update_count_q,
    input qstat_update_t                   update_base_q,
    input qstat_t                          live_q        [NumQueues]
);

  logic                     checks_on_q;
  logic                     record_valid_q;
  logic   [  QueueSelW-1:0] record_queue_q;
  logic   [QstatCounts-1:0] count_current;
  logic   [  NumQueues-1:0] record_hit;
  logic   [           31:0] total          [NumQueues];
  logic   [           31:0] total_expect_q [NumQueues];
  qstat_t                   update_live;
  logic   [ QstatBitsW-1:0] record_bits_q;
  logic   [ QstatBitsW-1:0] bits_expect_q  [NumQueues];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q    <= 1'b0;
      record_valid_q <= 1'b0;
      record_queue_q <= '0;
      record_bits_q  <= '0;
    end else begin
      checks_on_q <= 1'b1;
      record_valid_q <= done_valid && (done_record.status inside {CPL_OK, CPL_INVALID,
          CPL_FETCH_ERR, CPL_DMA_ERROR, CPL_ABORTED, CPL_FLUSHED});
      record_queue_q <= done_queue[QueueSelW-1:0];
      record_bits_q <= '0;
      if (done_valid && (done_record.status == CPL_OK) && !done_record.encode) begin
        record_bits_q <= QstatBitsW'(done_record.k) * ((done_code == CODE_DB) ? 2 : 1);
      end
    end
  end

  // The operand of an update must be the queue's current counters, which a
  // lost forward from the record ahead would break
  assign update_live = live_q[update_queue_q];

  always_comb begin
    for (int c = 0; c < QstatCounts; c++) begin
      count_current[c] = (update_live.count[c] == update_base_q.count);
    end
  end

  a_update_one_count :
  assert property (@(posedge clk) disable iff (!checks_on_q) $onehot0(update_count_q));
  a_update_count_current :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      update_valid_q |-> (update_count_q & ~count_current) == '0);
  a_update_sums_current :
  assert property (@(posedge clk) disable iff (!checks_on_q)
      update_valid_q |-> (update_base_q.bits == update_live.bits) &&
      (update_base_q.iterations == update_live.iterations) &&
      (update_base_q.early_stop == update_live.early_stop));

  // Hazards of the update pipeline
  c_same_queue_back_to_back :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      done_valid && update_valid_q && (done_queue[QueueSelW-1:0] == update_queue_q));
  c_ok_after_ok :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      done_valid && update_valid_q && (done_queue[QueueSelW-1:0] == update_queue_q) &&
      (done_record.status == CPL_OK) && update_count_q[0]);
  c_clear_with_update :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      update_valid_q && clear[update_queue_q]);
  c_clear_with_fetch :
  cover property (@(posedge clk) disable iff (!checks_on_q)
      done_valid && clear[done_queue[QueueSelW-1:0]]);

  // Every record of a defined status raises the sum of its queue's status
  // counters by one in the cycle after it arrives, and a clear restarts the
  // sum from that record
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    assign record_hit[q] = record_valid_q && (record_queue_q == QueueSelW'(q));

    always_comb begin
      total[q] = '0;
      for (int c = 0; c < QstatCounts; c++) begin
        total[q] = total[q] + live_q[q].count[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        total_expect_q[q] <= '0;
      end else begin
        total_expect_q[q] <= (clear[q] ? 32'd0 : total[q]) + 32'(record_hit[q]);
      end
    end

    a_no_record_lost :
    assert property (@(posedge clk) disable iff (!checks_on_q) total[q] == total_expect_q[q]);

    // K of an LTE decode, or 2N of a duo-binary one, lands with the record's count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bits_expect_q[q] <= '0;
      end else begin
        bits_expect_q[q] <= (clear[q] ? '0 : live_q[q].bits) + (record_hit[q] ? record_bits_q : '0);
      end
    end

    a_bits_of_record :
    assert property (@(posedge clk) disable iff (!checks_on_q) live_q[q].bits == bits_expect_q[q]);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Queue numbers need fewer bits in small builds
  logic unused_queue_bits;
  assign unused_queue_bits = ^{done_queue, done_record};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind mct_regs_stats mct_regs_stats_checker #(.NumQueues(NumQueues)) u_checker (.*);
