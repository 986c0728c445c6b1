# LLR byte aligner of the rate recovery walk, 320 MHz, units of ps
current_design mct_rr_llr_align

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Beats leave the fetch unit's prefetch FIFO, gated by the code of the job
mct_input_delay $light_share [get_ports {in_valid in_data*}]

# Flush is the job sequence's front load or the walk's kill, and the take
# and its byte count come from the walk's issue handshake at s4
mct_input_delay $share [get_ports {flush take take_count*}]

# The ready pops the prefetch FIFO beside the duo-binary store's ready, and
# the window and count go into the walk's issue compare at s4
mct_output_delay $share [all_outputs]
