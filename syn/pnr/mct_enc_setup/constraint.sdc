# Job setup of the encoder, 320 MHz, units of ps
current_design mct_enc_setup

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Budgets at the block boundary. A neighbour flop costs its clock-to-output and
# a wire (max at WC, min at BC without the wire), and a port that passes
# through logic of the neighbour gets a share of the period.
set flop_launch_max 150
set flop_launch_min 20
set flop_capture_max 100
set flop_capture_min 0
set light_share [expr {0.2 * $clk_period}]
set share [expr {0.4 * $clk_period}]

# Reset comes from the synchronizer flops in mct_top
set_input_delay -max $flop_launch_max -clock clk [get_ports rst_n]
set_input_delay -min $flop_launch_min -clock clk [get_ports rst_n]

# The job fields are the context unit's hand-off flops
set from_flops [get_ports {start_k* start_f1* start_f2* start_ncb* start_rv*}]
set_input_delay -max $flop_launch_max -clock clk $from_flops
set_input_delay -min $flop_launch_min -clock clk $from_flops

# Start is the encoder's accept, the context unit's valid flop ANDed with a
# free table entry and our own busy flag
set_input_delay -max $light_share -clock clk [get_ports start]
set_input_delay -min $flop_launch_min -clock clk [get_ports start]

# The result goes straight into the setup flops of the encoder's job table
set_output_delay -max $flop_capture_max -clock clk [get_ports result*]
set_output_delay -min $flop_capture_min -clock clk [get_ports result*]

# Busy makes the job ready back to the context unit, and done sets the
# table's setup flag and write enables
set to_table [get_ports {busy done}]
set_output_delay -max $share -clock clk $to_table
set_output_delay -min $flop_capture_min -clock clk $to_table
