// Abort cover points of the decode job table
module mct_desc_ctx_jobs_checker
  import mct_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     [JobSlots-1:0] busy_q,
    input logic     [JobSlots-1:0] abort_q,
    input logic     [JobSlots-1:0] taken_q,
    input logic     [JobSlots-1:0] rr_done_q,
    input logic     [JobSlots-1:0] commit_q,
    input logic     [JobSlots-1:0] written_q,
    input logic     [QueueMax-1:0] queue_abort,
    input logic     [QueueIdW-1:0] job_queue_q   [JobSlots],
    input logic     [         1:0] shadow_count_q,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot field of a shadow entry is read
    input dec_cfg_t                shadow_q      [       2]
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  // A slot that takes its abort bit in this cycle, and where its job is
  logic [JobSlots-1:0] abort_start;
  logic [JobSlots-1:0] in_shadow;

  always_comb begin
    for (int slot = 0; slot < JobSlots; slot++) begin
      abort_start[slot] = busy_q[slot] && !written_q[slot] && !abort_q[slot] &&
          queue_abort[job_queue_q[slot]];
      in_shadow[slot] = ((shadow_count_q >= 2'd1) && (shadow_q[0].slot == JobSlotW'(slot))) ||
          ((shadow_count_q == 2'd2) && (shadow_q[1].slot == JobSlotW'(slot)));
    end
  end

  abort_decode_job_table :
  cover property (@(posedge clk) disable iff (!checks_on) |(abort_start & ~taken_q));

  abort_decode_shadow :
  cover property (@(posedge clk) disable iff (!checks_on)
      |(abort_start & rr_done_q & ~commit_q & in_shadow));

endmodule

bind mct_desc_ctx_jobs mct_desc_ctx_jobs_checker u_jobs_checker (.*);
