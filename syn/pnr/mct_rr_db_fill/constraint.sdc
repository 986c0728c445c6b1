# Duo-binary stream store of rate recovery, 320 MHz, units of ps
current_design mct_rr_db_fill

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Job values are held in the job sequence's registers for the whole pass
mct_input_delay $flop_launch_max [get_ports {cfg_n* cfg_y_kept* cfg_e*}]

# LLR beats leave the fetch unit's prefetch FIFO, gated by the code of the job
mct_input_delay $light_share [get_ports {llr_valid llr_data*}]

# Start and kill are pass commands of the job sequence
mct_input_delay $share [get_ports {start kill}]

# Writes pass the OR with the walk's writes into the buffer macros, the
# ready pops the prefetch FIFO and done ends the job sequence's pass
mct_output_delay $share [all_outputs]
