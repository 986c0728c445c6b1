# Array of the rate recovery walk banks, 320 MHz, units of ps
current_design mct_rr_walk_array

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The group at s5 and the s6 valid are flops of the walk banks, and the
# first-pass flag decodes the s6 mode
mct_input_delay $flop_launch_max [get_ports {s5_* s6_valid}]
mct_input_delay $light_share [get_ports s6_first]

# Kill is a pass command of the job sequence
mct_input_delay $share [get_ports kill]

# Buffer data leaves the macros through the wrapper's tile select
mct_input_delay $light_share [get_ports buf_rd_data*]

# Reads pass the select against the deinterleave's reads into the macros,
# and the bank hits go to the bound checker only
mct_output_delay $share [all_outputs]
