# APB decode and glue logic of the register file, 320 MHz, units of ps
current_design mct_regs_apb

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# An access crosses this unit twice in one cycle, so we budget it as a chain.
# The APB flops outside the block take 0.2 T, our address decode runs to
# 0.4 T, the units' decode and read multiplexers to 0.6 T and our error and
# write strobes to 0.8 T, which leaves the units' register enables 0.2 T.
set decode_out [expr {$clk_period - $share}]
set unit_read [expr {$clk_period - $share}]

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# APB and the interrupt are top-level ports, taken to be registered on the far
# side as in the whole-design constraints
mct_input_delay $light_share [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot*}]
mct_output_delay $light_share [get_ports {pready prdata* pslverr irq}]

# Address decode for the ring, table and statistics units. The statistics
# snapshot and clear skip the error decode, so they leave with it.
mct_output_delay $decode_out [get_ports {access write_bits* queue_hit queue_onehot* queue_sel*
  queue_offset* stats_sel* stats_word* stats_snapshot* stats_clear*}]

# Hit, error and read data come back from the units' page decode and read
# multiplexers, with flush access and flush ready, which gate the raw APB
# decode of the ring unit. Free slots are ring distance compares.
mct_input_delay $unit_read [get_ports {tables_hit tables_error tables_data* ring_error
  ring_data* stats_data* flush_access* flush_ready* slot_free*}]

# Accepted writes wait for the access error and drive register enables in the
# units, and the arbiter's eligibility ends in its grant flops
mct_output_delay $light_share [get_ports {write tables_write perf_clear arbiter_eligible*}]

# Counters, written records, raise flags, registers, pause and flush state and
# grants are flops of the units
mct_input_delay $flop_launch_max [get_ports {perf_cycles* perf_busy* perf_blocks* perf_idle_*
  perf_engine_busy* perf_running_max* perf_drain_wait* done_valid done_queue* done_ok
  coalesce_raise* enable* pause* flush_busy* accept_valid accept_queue*}]

# Head class and the DMA idle flag are flops. Head valid, room and the
# context and completion idle flags are state compares and ANDs.
mct_input_delay $flop_launch_max [get_ports {ctx_regs_head_class* dma_regs_idle}]
mct_input_delay $light_share [get_ports {ctx_regs_head_valid* ctx_regs_room_* ctx_regs_idle
  cpl_idle}]

# The written record and the error pause are two gates on completion writer
# flops, which the statistics, interrupt and flush units take as such
mct_output_delay [expr {$clk_period - $light_share}] [get_ports {done_written error_pause*}]

# The flush mark goes into the context unit's acceptance
mct_output_delay $share [get_ports accept_flush]
