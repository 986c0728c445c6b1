# Boundary store of the decoder, 320 MHz, units of ps
current_design mct_bnd_store

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Issues at s1, tail betas and the engines' metrics and valids are flops
mct_input_delay $flop_launch_max [get_ports {rd_issue* tail_beta* out_beta* out_alpha*}]

# The read valid gates s1 with the issue's first flag, and the contexts'
# configuration leaves the block units' registers through the owner select
mct_input_delay $light_share [get_ports {rd_valid* ctx_cfg*}]

# Segment owners are decoded in iteration control from the contexts' status,
# the fence mask follows the owner's mask, and the ranks count the unfenced
# engines of each group in the engine array
mct_input_delay $share [get_ports {seg_ctx* seg_owned* fence_mask* engine_rank*}]

# Initial metrics go straight into the engines' init flops under their enables,
# and idle goes into the drain logic of iteration control. The engines budget
# their init inputs for the store's own selects, so the selects get the period here.
mct_output_delay $flop_capture_max [get_ports {init_alpha* init_beta*}]
mct_output_delay $share [get_ports idle*]
