# Extrinsic memory of the decoder, 320 MHz, units of ps
current_design mct_ext_mem

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Read and write addresses are the decoder's s2 and w3 flops
mct_input_delay $flop_launch_max [get_ports {rd_addr* wr_addr*}]

# A read is skipped on the first half-iteration, a gate on the s2 enable
# with the owner's no-apr flag
mct_input_delay $light_share [get_ports rd_en*]

# Write enables and data leave the scatter network of the write side
mct_input_delay $share [get_ports {wr_en* wr_data*}]

# Read data goes through the gather network into the engines' input flops
mct_output_delay $share [all_outputs]
