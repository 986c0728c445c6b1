# Duo-binary rows of the rate recovery deinterleave, 320 MHz, units of ps
current_design mct_rr_db_rows

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Puncturing patterns, periods and offsets are the job's registers, and the
# row is the deinterleave's read row flop
mct_input_delay $flop_launch_max [get_ports {cfg_pattern* cfg_period* cfg_offset* read_row*}]

# Buffer data leaves the macros through the wrapper's tile select
mct_input_delay $light_share [get_ports rd_data*]

# Start and the read handshake come from the deinterleave's pass logic
mct_input_delay $share [get_ports {start read_fire}]

# Addresses pass the buffer's read select into the macros, and the row the
# saturation and the LTE/duo-binary select before the row FIFO
mct_output_delay $share [all_outputs]
