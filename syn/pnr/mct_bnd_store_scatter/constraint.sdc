# Scatter lane network of the boundary store, 320 MHz, units of ps
current_design mct_lane_net

# The network has no flops, so the clock of the store around it is virtual
set clk_period 3125
create_clock -name clk -period $clk_period

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Metrics and their valids are the engines' output flops
mct_input_delay $flop_launch_max [get_ports {in_valid* in_data*}]

# Groups and shifts follow the segment owner, which is decoded in iteration
# control, and the fence mask follows the owner's mask
mct_input_delay $share [get_ports {fence_mask* group_log* shift*}]

# Scattered values go through the bank write select into the macros and the
# pending registers
mct_output_delay $light_share [all_outputs]
