# Trellis stage of the encoder, 320 MHz, units of ps
current_design mct_enc_trellis

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Start comes from the encoder's stage flags and busy flags, and the job and
# setup fields are table flops behind the two-entry select of the stage pointer
set from_table [get_ports {start cfg_*}]
mct_input_delay $light_share $from_table

# Store bytes and bank bits leave the input stage's read multiplexers, which
# pick one of 768 bytes in one of two stores
set from_store [get_ports {nat_byte* bank_bit*}]
mct_input_delay $share $from_store

# Every output enters logic before a flop: the store read multiplexers of the
# input stage, the staging window shifts and the encoder's stage flags
mct_output_delay $share [all_outputs]
