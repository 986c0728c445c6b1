# Stream of the rate recovery deinterleave, 320 MHz, units of ps
current_design mct_rr_deint_stream

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The read valid, column selects, column and start are flops of the
# deinterleave, and the duo-binary flag is a job register
mct_input_delay $flop_launch_max [get_ports {data_valid sel* col* start db}]

# Buffer data leaves the macros through the wrapper's tile select
mct_input_delay $light_share [get_ports rd_data*]

# Duo-binary rows come through the row unit's select and saturation
mct_input_delay $share [get_ports db_row*]

# Filler flags and bank lanes are one add and compare from the writer's
# flops, while the pop and fire wait for the chunk length and the abort
mct_input_delay $light_share [get_ports {filler* bank_lane*}]
mct_input_delay $share [get_ports {row_pop chunk_fire}]

# Queue flags go into the read and write handshakes of the deinterleave, and
# the write data and tails into the code block buffer and the tail registers
mct_output_delay $share [all_outputs]
