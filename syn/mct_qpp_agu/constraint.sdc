# 320 MHz, units of ps
current_design mct_qpp_agu

set clk_period 3125

# Configuration and commands come from flops of the sequencer. The rows and
# sub-block indices still go through the bank add and the network selects, so
# we leave them half of the cycle.
set input_delay 150
set output_delay [expr {$clk_period * 0.5}]

create_clock -name clk -period $clk_period [get_ports clk]
set_input_delay $input_delay -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $output_delay -clock clk [all_outputs]
