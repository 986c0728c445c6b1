# One SISO engine inside the decoder's engine array, 320 MHz, units of ps
current_design mct_siso

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Job settings, step flags, channel values and a priori values come from the
# decoder's configuration, issue and permutation network flops (a priori
# values pass one AND gate on the way)
set from_flops [get_ports {cfg_algo cfg_scale* cfg_code in_first in_last in_lane_first
  in_lane_last in_sys* in_apr* in_par*}]
mct_input_delay $flop_launch_max $from_flops

# The input valid is gated by the lane map of the engine array (rank count,
# add and compare), and the initial metrics by the boundary store's selects
set from_logic [get_ports {in_valid in_alpha_init* in_beta_init*}]
mct_input_delay $share $from_logic

# Extrinsics and hard decisions enter the scatter networks, the metrics the
# boundary store's write selects, and the idle flag the drain logic of
# iteration control, all before a flop
mct_output_delay $share [all_outputs]
