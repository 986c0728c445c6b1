# One SISO engine inside the decoder's engine array, 320 MHz, units of ps
current_design mct_siso

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Budgets at the block boundary. A neighbour flop costs its clock-to-output and
# a wire (max at WC, min at BC without the wire), and a port that passes
# through logic of the neighbour gets a share of the period.
set flop_launch_max 150
set flop_launch_min 20
set flop_capture_max 100
set flop_capture_min 0
set share [expr {0.4 * $clk_period}]

# Reset comes from the synchronizer flops in mct_top
set_input_delay -max $flop_launch_max -clock clk [get_ports rst_n]
set_input_delay -min $flop_launch_min -clock clk [get_ports rst_n]

# Job settings, step flags, channel values and a priori values come from the
# decoder's configuration, issue and permutation network flops (a priori
# values pass one AND gate on the way)
set from_flops [get_ports {cfg_algo cfg_scale* in_first in_last in_lane_first
  in_lane_last in_sys* in_apr* in_par*}]
set_input_delay -max $flop_launch_max -clock clk $from_flops
set_input_delay -min $flop_launch_min -clock clk $from_flops

# The input valid is gated by the lane map of the engine array (rank count,
# add and compare), and the initial metrics by the boundary store's selects
set from_logic [get_ports {in_valid in_alpha_init* in_beta_init*}]
set_input_delay -max $share -clock clk $from_logic
set_input_delay -min $flop_launch_min -clock clk $from_logic

# Extrinsics and hard decisions enter the scatter networks, the metrics the
# boundary store's write selects, and the idle flag the drain logic of
# iteration control, all before a flop
set_output_delay -max $share -clock clk [all_outputs]
set_output_delay -min $flop_capture_min -clock clk [all_outputs]
