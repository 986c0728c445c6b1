// Saturating performance counters, the longest idle-ready run and the most blocks at once
module mct_regs_perf
  import mct_pkg::*;
#(
    parameter  int unsigned NumSiso  = 16,
    localparam int unsigned BlocksW  = $clog2(pack_segments(NumSiso) + 1),
    localparam int unsigned EnginesW = $clog2(NumSiso + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                clear,
    input logic                dec_regs_perf_busy,
    input logic                dec_regs_perf_block,
    input logic                dec_regs_perf_idle_ready,
    input logic                dec_regs_perf_idle_not_ready,
    input logic                dec_regs_perf_drain_wait,
    input logic [ BlocksW-1:0] dec_regs_perf_blocks,
    input logic [EnginesW-1:0] dec_regs_perf_engines,

    output logic [31:0] perf_cycles,
    output logic [31:0] perf_busy,
    output logic [31:0] perf_blocks,
    output logic [31:0] perf_idle_ready,
    output logic [31:0] perf_idle_not_ready,
    output logic [31:0] perf_idle_max,
    output logic [31:0] perf_engine_busy,
    output logic [31:0] perf_running_max,
    output logic [31:0] perf_drain_wait
);

  function automatic logic [31:0] saturating_increment(logic [31:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  logic [31:0] cycles_q;
  logic [31:0] busy_q;
  logic [31:0] blocks_q;
  logic [31:0] idle_ready_q;
  logic [31:0] idle_not_ready_q;
  logic [31:0] idle_run_q;
  logic [31:0] idle_max_q;
  logic [31:0] idle_run_next;
  logic [31:0] engine_busy_q;
  logic [32:0] engine_busy_sum;
  logic [BlocksW-1:0] running_max_q;
  logic [31:0] drain_wait_q;

  assign idle_run_next   = saturating_increment(idle_run_q);
  assign engine_busy_sum = 33'(engine_busy_q) + 33'(dec_regs_perf_engines);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q         <= '0;
      busy_q           <= '0;
      blocks_q         <= '0;
      idle_ready_q     <= '0;
      idle_not_ready_q <= '0;
      idle_run_q       <= '0;
      idle_max_q       <= '0;
      engine_busy_q    <= '0;
      running_max_q    <= '0;
      drain_wait_q     <= '0;
    end else if (clear) begin
      cycles_q         <= '0;
      busy_q           <= '0;
      blocks_q         <= '0;
      idle_ready_q     <= '0;
      idle_not_ready_q <= '0;
      idle_run_q       <= '0;
      idle_max_q       <= '0;
      engine_busy_q    <= '0;
      running_max_q    <= '0;
      drain_wait_q     <= '0;
    end else begin
      cycles_q <= saturating_increment(cycles_q);
      if (dec_regs_perf_busy) begin
        busy_q <= saturating_increment(busy_q);
      end
      if (dec_regs_perf_block) begin
        blocks_q <= saturating_increment(blocks_q);
      end
      if (dec_regs_perf_idle_not_ready) begin
        idle_not_ready_q <= saturating_increment(idle_not_ready_q);
      end
      if (dec_regs_perf_drain_wait) begin
        drain_wait_q <= saturating_increment(drain_wait_q);
      end

      // Engine cycles and blocks at once
      if (dec_regs_perf_engines != '0) begin
        engine_busy_q <= engine_busy_sum[32] ? '1 : engine_busy_sum[31:0];
      end
      if (dec_regs_perf_blocks > running_max_q) begin
        running_max_q <= dec_regs_perf_blocks;
      end

      // The running length never exceeds the maximum, and grows by one a
      // cycle, so an equal compare is enough to keep the maximum exact
      if (dec_regs_perf_idle_ready) begin
        idle_ready_q <= saturating_increment(idle_ready_q);
        idle_run_q   <= idle_run_next;
        if (idle_run_q == idle_max_q) begin
          idle_max_q <= idle_run_next;
        end
      end else begin
        idle_run_q <= '0;
      end
    end
  end

  assign perf_cycles         = cycles_q;
  assign perf_busy           = busy_q;
  assign perf_blocks         = blocks_q;
  assign perf_idle_ready     = idle_ready_q;
  assign perf_idle_not_ready = idle_not_ready_q;
  assign perf_idle_max       = idle_max_q;
  assign perf_engine_busy    = engine_busy_q;
  assign perf_running_max    = 32'(running_max_q);
  assign perf_drain_wait     = drain_wait_q;

endmodule
