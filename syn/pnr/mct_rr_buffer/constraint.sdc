# Rate recovery buffer, 320 MHz, units of ps
current_design mct_rr_buffer

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Writes come from the walk arrays' s7 flops or the duo-binary store through
# an OR
mct_input_delay $light_share [get_ports wr_*]

# Reads are the deinterleave's or the walk's, picked by the deinterleave's
# reading flag, and the deinterleave's enable waits for its row queue
mct_input_delay $share [get_ports rd_*]

# Read data feeds the walk's saturating add and the deinterleave's column
# permutation
mct_output_delay $share [all_outputs]
