# Gather lane network of the boundary store, 320 MHz, units of ps
current_design mct_lane_net

# The network has no flops, so the clock of the store around it is virtual
set clk_period 3125
create_clock -name clk -period $clk_period

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Beta reads come straight from the banks' macro outputs at s4, and the
# alphas from the commit registers through the half select
mct_input_delay $light_share [get_ports {in_valid* in_data*}]

# Groups and shifts follow the segment owner, which is decoded in iteration
# control, and the fence mask follows the owner's mask
mct_input_delay $share [get_ports {fence_mask* group_log* shift*}]

# Gathered values pass the start-value select into the engines' input logic
mct_output_delay $share [all_outputs]
