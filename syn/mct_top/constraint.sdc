# 320 MHz, units of ps
current_design mct_top

set clk_period 3125

# APB and AXI ports are taken to be registered on the far side
set input_delay [expr {$clk_period * 0.2}]
set output_delay [expr {$clk_period * 0.2}]

create_clock -name clk -period $clk_period [get_ports clk]
set_input_delay $input_delay -clock clk \
  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay $output_delay -clock clk [all_outputs]

# The reset input only reaches the synchronizer
set_false_path -from [get_ports rst_n]
