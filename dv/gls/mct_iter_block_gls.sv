// Block control with the routed netlist on context 0
//
// Only context 0 is laid out, because its group can span every segment. The
// other contexts keep their RTL, which the gate-level script renames to
// mct_iter_block_rtl.
module mct_iter_block
  import mct_pkg::*;
  import mct_iter_pkg::*;
#(
    parameter  int unsigned NumSiso        = SisoMax,
    parameter  int unsigned Context        = 0,
    localparam int unsigned Segments       = pack_segments(NumSiso),
    localparam int unsigned SegmentEngines = NumSiso / Segments
) (
    input logic clk,
    input logic rst_n,

    // Commit of a block onto this context
    input logic commit,
    input dec_cfg_t commit_cfg,
    input logic commit_buffer,
    input logic [JobSlots-1:0] abort_seen,

    // Fence
    input  logic [NumSiso-1:0] global_fence_mask,
    output logic [NumSiso-1:0] fence_mask,

    // Datapath
    output dec_cfg_t cfg,
    output logic started,
    output logic half,
    output logic issue_valid,
    output issue_t issue,
    output logic agu_init,
    output logic agu_forward,
    input logic pipe_idle,

    // Post unit
    output logic post_request,
    output post_job_t post_job,
    input logic post_grant,
    input logic [1:0] hold,
    input logic verdict_valid,
    input logic verdict_crc_pass,
    input logic verdict_stable,
    output logic retire,
    output logic retire_ok,

    output block_status_t status
);

  if (Context == 0) begin : g_netlist
    mct_iter_block_netlist u_netlist (
        .clk              (clk),
        .rst_n            (rst_n),
        .commit           (commit),
        .commit_cfg       (commit_cfg),
        .commit_buffer    (commit_buffer),
        .abort_seen       (abort_seen),
        .global_fence_mask(global_fence_mask),
        .fence_mask       (fence_mask),
        .cfg              (cfg),
        .started          (started),
        .half             (half),
        .issue_valid      (issue_valid),
        .issue            (issue),
        .agu_init         (agu_init),
        .agu_forward      (agu_forward),
        .pipe_idle        (pipe_idle),
        .post_request     (post_request),
        .post_job         (post_job),
        .post_grant       (post_grant),
        .hold             (hold),
        .verdict_valid    (verdict_valid),
        .verdict_crc_pass (verdict_crc_pass),
        .verdict_stable   (verdict_stable),
        .retire           (retire),
        .retire_ok        (retire_ok),
        .status           (status)
    );
  end else begin : g_rtl
    mct_iter_block_rtl #(
        .NumSiso(NumSiso),
        .Context(Context)
    ) u_rtl (
        .clk              (clk),
        .rst_n            (rst_n),
        .commit           (commit),
        .commit_cfg       (commit_cfg),
        .commit_buffer    (commit_buffer),
        .abort_seen       (abort_seen),
        .global_fence_mask(global_fence_mask),
        .fence_mask       (fence_mask),
        .cfg              (cfg),
        .started          (started),
        .half             (half),
        .issue_valid      (issue_valid),
        .issue            (issue),
        .agu_init         (agu_init),
        .agu_forward      (agu_forward),
        .pipe_idle        (pipe_idle),
        .post_request     (post_request),
        .post_job         (post_job),
        .post_grant       (post_grant),
        .hold             (hold),
        .verdict_valid    (verdict_valid),
        .verdict_crc_pass (verdict_crc_pass),
        .verdict_stable   (verdict_stable),
        .retire           (retire),
        .retire_ok        (retire_ok),
        .status           (status)
    );
  end

endmodule
