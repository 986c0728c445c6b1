# Staging RAM of the encoder and the row copy, 320 MHz, units of ps
current_design mct_enc_staging

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The matrix writes and the last flag are the trellis stage's output flops
set from_trellis [get_ports {mat_wr*}]
mct_input_delay $flop_launch_max $from_trellis

# Both starts come from the encoder's stage flags, and the row counts are
# table flops behind the two-entry select of the stage pointer
set from_table [get_ports {wr_start wr_rows* copy_start copy_rows*}]
mct_input_delay $light_share $from_table

# Every output enters logic before a flop. The row number is decoded into the
# write enables of 193 matrix rows, and each data bit fans out to the same bit
# of every row, so neither is a plain flop input. Busy and done go to the
# encoder's stage flags.
mct_output_delay $share [all_outputs]
