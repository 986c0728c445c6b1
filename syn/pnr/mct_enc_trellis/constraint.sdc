# Trellis stage of the encoder, 320 MHz, units of ps
current_design mct_enc_trellis

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Budgets at the block boundary. A neighbour flop costs its clock-to-output and
# a wire (max at WC, min at BC without the wire), and a port that passes
# through logic of the neighbour gets a share of the period.
set flop_launch_max 150
set flop_launch_min 20
set flop_capture_min 0
set light_share [expr {0.2 * $clk_period}]
set share [expr {0.4 * $clk_period}]

# Reset comes from the synchronizer flops in mct_top
set_input_delay -max $flop_launch_max -clock clk [get_ports rst_n]
set_input_delay -min $flop_launch_min -clock clk [get_ports rst_n]

# Start comes from the encoder's stage flags and busy flags, and the job and
# setup fields are table flops behind the two-entry select of the stage pointer
set from_table [get_ports {start cfg_*}]
set_input_delay -max $light_share -clock clk $from_table
set_input_delay -min $flop_launch_min -clock clk $from_table

# Store bytes and bank bits leave the input stage's read multiplexers, which
# pick one of 768 bytes in one of two stores
set from_store [get_ports {nat_byte* bank_bit*}]
set_input_delay -max $share -clock clk $from_store
set_input_delay -min $flop_launch_min -clock clk $from_store

# Every output enters logic before a flop: the store read multiplexers of the
# input stage, the staging window shifts and the encoder's stage flags
set_output_delay -max $share -clock clk [all_outputs]
set_output_delay -min $flop_capture_min -clock clk [all_outputs]
