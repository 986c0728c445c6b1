# Performance counters of the register file, 320 MHz, units of ps
current_design mct_regs_perf

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The clear is an accepted APB write, which waits for the access error
mct_input_delay $share [get_ports clear]

# The decoder's performance strobes are gated flags, but the engine and block
# counts (and the busy flag taken from the block count) are sums over its
# engines and segments
mct_input_delay $light_share [get_ports dec_regs_perf_*]
mct_input_delay $share [get_ports {dec_regs_perf_busy dec_regs_perf_blocks* dec_regs_perf_engines*}]

# The counters go into the register file's read multiplexer
mct_output_delay $share [get_ports perf_*]
