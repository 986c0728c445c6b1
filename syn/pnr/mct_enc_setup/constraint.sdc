# Job setup of the encoder, 320 MHz, units of ps
current_design mct_enc_setup

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The job fields are the context unit's hand-off flops
set from_flops [get_ports {start_k* start_f1* start_f2* start_ncb* start_rv*}]
mct_input_delay $flop_launch_max $from_flops

# Start is the encoder's accept, the context unit's valid flop ANDed with a
# free table entry and our own busy flag
mct_input_delay $light_share [get_ports start]

# The result goes straight into the setup flops of the encoder's job table
mct_output_delay $flop_capture_max [get_ports result*]

# Busy makes the job ready back to the context unit, and done sets the
# table's setup flag and write enables
set to_table [get_ports {busy done}]
mct_output_delay $share $to_table
