# Descriptor validation of the context unit, 320 MHz, units of ps
current_design mct_desc_ctx_check

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The fetched descriptor, its queue and its error are flops of the prefetch
mct_input_delay $flop_launch_max [get_ports {fetched_valid fetched_queue* fetched_desc*
  fetched_error}]

# The ready enters the prefetch's beat handshake, and the loaded head and the
# result go into the enables and state of the head registers
mct_output_delay $share [all_outputs]
