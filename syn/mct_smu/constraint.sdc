# 320 MHz, units of ps
current_design mct_smu

set clk_period 3125

# Every input comes straight from a flop of the engine, so the input delay is one
# clock-to-output time with some margin. The outputs feed flops and RAM inputs.
set input_delay 150
set output_delay [expr {$clk_period * 0.2}]

create_clock -name clk -period $clk_period [get_ports clk]
set_input_delay $input_delay -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $output_delay -clock clk [all_outputs]
