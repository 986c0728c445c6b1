// Result order and store interlocks of the iteration control
module mct_iter_ctrl_checker
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso = SisoMax,
    localparam int unsigned StaleW  = $clog2(PostDepth + 1),
    localparam int unsigned Groups  = ChunkRows / NumSiso,
    localparam int unsigned GroupW  = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned Words   = hd_words(NumSiso),
    localparam int unsigned HdWordW = $clog2(Words)
) (
    input logic clk,
    input logic rst_n,

    // The checker reads a few fields of the shared structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic dec_ctx_commit,
    input dec_cfg_t ctx_dec_cfg,
    input logic [JobSlots-1:0] ctx_dec_abort,
    input logic dec_ctx_result_valid,
    input dec_result_t dec_ctx_result,
    input logic dec_cb_release_valid,

    input logic [1:0][NumSiso-1:0] hd_wr_en,
    input logic [1:0][NumSiso-1:0] hd_wr_bit,
    input logic [1:0][NumSiso-1:0][HdWordW-1:0] hd_wr_word,
    input logic [1:0][GroupW-1:0] hd_wr_group,
    input logic hd_buffer_q,
    input logic [1:0] post_hold,
    input logic post_push,
    input post_job_t post_job,
    input logic post_ready,
    input logic verdict_valid,
    input logic verdict_stable,
    input logic wait_done,
    input logic verdict_pending_q,
    input logic [StaleW-1:0] stale_verdicts_q,
    input logic block_active,
    input logic stop_q,
    input logic [IterW-1:0] iter_q,
    input dec_cfg_t cfg_q,
    input logic issue_valid,
    input logic half_q,
    input logic seq_busy,
    input logic abort_q,
    input logic [NumSiso-1:0] fence_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Depth = 16;
  localparam int unsigned PtrW = $clog2(Depth);

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  // Slots of committed blocks, in commit order
  logic [JobSlotW-1:0] slot_q[Depth];
  logic [PtrW:0] commits_q;
  logic [PtrW:0] results_q;
  logic [PtrW:0] releases_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits_q  <= '0;
      results_q  <= '0;
      releases_q <= '0;
    end else begin
      if (dec_ctx_commit) commits_q <= commits_q + 1'b1;
      if (dec_ctx_result_valid) results_q <= results_q + 1'b1;
      if (dec_cb_release_valid) releases_q <= releases_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_ctx_commit) slot_q[commits_q[PtrW-1:0]] <= ctx_dec_cfg.slot;
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_result_valid |-> (results_q != commits_q))
  else $error("result without a committed block");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_result_valid |-> (dec_ctx_result.slot == slot_q[results_q[PtrW-1:0]]))
  else $error("result out of commit order");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_cb_release_valid |-> (releases_q != commits_q))
  else $error("region released twice");

  assert property (@(posedge clk) disable iff (!checks_on)
      (commits_q - results_q) <= (PtrW + 1)'(Depth - 1))
  else $error("too many blocks between commit and result");

  // A held store buffer is never written
  assert property (@(posedge clk) disable iff (!checks_on) (|hd_wr_en) |-> !post_hold[hd_buffer_q])
  else $error("hard-decision buffer written while the post unit reads it");

  assert property (@(posedge clk) disable iff (!checks_on) post_push |-> post_ready)
  else $error("post unit overrun");

  // Verdicts answer posted checks, and no constituent-2 half runs while one is owed
  assert property (@(posedge clk) disable iff (!checks_on)
      verdict_valid |-> verdict_pending_q || (stale_verdicts_q != '0))
  else $error("CRC verdict nobody waits for");

  assert property (@(posedge clk) disable iff (!checks_on)
      (issue_valid && half_q) |-> !verdict_pending_q)
  else $error("constituent-2 half-iteration started before the CRC verdict");

  assert property (@(posedge clk) disable iff (!checks_on)
      seq_busy |-> (iter_q >= IterW'(1)) && (iter_q <= cfg_q.it_max))
  else $error("iteration count out of range");

  // Stability compare of the reader against a compare of every write with the
  // other buffer, which is how the decisions are compared while they arrive
  typedef logic [1:0][NumSiso-1:0][Groups-1:0] hd_word_t;

  hd_word_t shadow_q[2][Words];
  logic [1:0][NumSiso-1:0] write_differs;
  logic written_changed_q;
  logic expect_compare_q;
  logic expect_stable_q;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        write_differs[half][bank] = hd_wr_en[half][bank] &&
            (shadow_q[!hd_buffer_q][hd_wr_word[half][bank]][half][bank][hd_wr_group[half]] !=
             hd_wr_bit[half][bank]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NumSiso; bank++) begin
        if (hd_wr_en[half][bank]) begin
          shadow_q[hd_buffer_q][hd_wr_word[half][bank]][half][bank][hd_wr_group[half]] <=
              hd_wr_bit[half][bank];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_changed_q <= 1'b0;
    else if (wait_done) written_changed_q <= 1'b0;
    else if (|write_differs) written_changed_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (post_push && (post_job.kind == POST_CHECK)) begin
      expect_compare_q <= post_job.compare;
      expect_stable_q  <= !(written_changed_q || (|write_differs));
    end
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      (post_push && post_job.compare) |->
      (post_job.kind == POST_CHECK) && (post_job.iterations >= IterW'(2)))
  else $error("stability compare outside a check job of iteration 2 or later");

  assert property (@(posedge clk) disable iff (!checks_on)
      (verdict_valid && (stale_verdicts_q == '0)) |->
      (verdict_stable == (expect_compare_q && expect_stable_q)))
  else $error("stability verdict differs from the compare of the written decisions");

  // Abort bits one cycle late, as the decoder samples them. A block is aborted when its
  // bit is seen at commit, or while it runs and no stop verdict has passed.
  logic [JobSlots-1:0] abort_seen_q;
  logic active_abort;
  logic aborted_q[Depth];
  logic [PtrW-1:0] active_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_seen_q <= '0;
    else abort_seen_q <= ctx_dec_abort;
  end

  assign active_abort = block_active && !stop_q && abort_seen_q[cfg_q.slot];
  assign active_index = commits_q[PtrW-1:0] - 1'b1;

  always_ff @(posedge clk) begin
    if (dec_ctx_commit) aborted_q[commits_q[PtrW-1:0]] <= abort_seen_q[ctx_dec_cfg.slot];
    else if (active_abort) aborted_q[active_index] <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!checks_on)
      (post_push && (post_job.kind == POST_FINAL)) |-> !aborted_q[active_index])
  else $error("output posted for an aborted block");

  assert property (@(posedge clk) disable iff (!checks_on)
      dec_ctx_result_valid |-> (dec_ctx_result.aborted == aborted_q[results_q[PtrW-1:0]]))
  else $error("aborted flag of a result does not match the abort bit");

  assert property (@(posedge clk) disable iff (!checks_on)
      (dec_ctx_result_valid && dec_ctx_result.aborted) |->
      (dec_ctx_result.iterations == '0) && !dec_ctx_result.crc_checked &&
      !dec_ctx_result.crc_pass && !dec_ctx_result.dma_error)
  else $error("aborted result with iterations or flags");

  assert property (@(posedge clk) disable iff (!checks_on)
      block_active |-> (results_q != commits_q))
  else $error("result of a block that still runs");

  // Aborts of the active block and of a retiring one
  logic [JobSlots-1:0] retiring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retiring_q <= '0;
    end else begin
      if (dec_ctx_result_valid) retiring_q[dec_ctx_result.slot] <= 1'b0;
      if (post_push && (post_job.kind == POST_FINAL)) retiring_q[post_job.slot] <= 1'b1;
    end
  end

  abort_decode_active :
  cover property (@(posedge clk) disable iff (!checks_on) active_abort && !abort_q);

  abort_decode_retiring :
  cover property (@(posedge clk) disable iff (!checks_on)
      |(ctx_dec_abort & ~abort_seen_q & retiring_q));

  // Fences while a block runs. The small build cannot fence four engines, since that is all
  // of them.
  logic [LaneCountW:0] fenced_count;

  assign fenced_count = (LaneCountW + 1)'($countones(fence_q));

  fence_one_engine :
  cover property (@(posedge clk) disable iff (!checks_on) block_active && (fenced_count == 6'd1));
  fence_four_engines :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_active && (NumSiso > 4) && (fenced_count == 6'd4));
  fence_all_but_one :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_active && (fenced_count == (LaneCountW + 1)'(NumSiso - 1)));

  // Lanes and block sizes of the blocks committed to the array
  logic block_commit;

  assign block_commit = dec_ctx_commit && !ctx_dec_cfg.skip && !abort_seen_q[ctx_dec_cfg.slot];

  decode_p1 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(1)));
  decode_p2 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(2)));
  decode_p3 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(3)));
  decode_p4 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(4)));
  decode_p5 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(5)));
  decode_p6 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(6)));
  decode_p7 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(7)));
  decode_p8 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(8)));
  decode_p9 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(9)));
  decode_p10 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(10)));
  decode_p11 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(11)));
  decode_p12 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(12)));
  decode_p13 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(13)));
  decode_p14 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(14)));
  decode_p15 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(15)));
  decode_p16 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.p == LaneCountW'(16)));
  decode_k40 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.code == CODE_LTE) && (ctx_dec_cfg.k == KW'(40)));
  decode_k6104 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.code == CODE_LTE) && (ctx_dec_cfg.k == KW'(6104)));
  decode_k6144 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.code == CODE_LTE) && (ctx_dec_cfg.k == KW'(6144)));

  duo_binary_block :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.code == CODE_DB));
  duo_binary_one_lane :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.code == CODE_DB) && (ctx_dec_cfg.p == LaneCountW'(1)));
  duo_binary_n2400 :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_commit && (ctx_dec_cfg.code == CODE_DB) && (ctx_dec_cfg.k == KW'(2400)));
  duo_binary_early_stop :
  cover property (@(posedge clk) disable iff (!checks_on)
      block_active && !stop_q && verdict_valid && (stale_verdicts_q == '0) &&
      (cfg_q.code == CODE_DB) && verdict_stable);

endmodule

bind mct_iter_ctrl mct_iter_ctrl_checker #(.NumSiso(NumSiso)) u_iter_ctrl_checker (.*);
