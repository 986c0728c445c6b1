# Bit selection and beat packing of the encoder, 320 MHz, units of ps
current_design mct_enc_select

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

# Start comes from the encoder's stage flags, and the job and setup fields are
# table flops behind the two-entry select of the stage pointer
set from_table [get_ports {start cfg_*}]
set_input_delay -max $light_share -clock clk $from_table
set_input_delay -min $flop_launch_min -clock clk $from_table

# Push ready is the output stage's buffer count compare, and flush is its drop
# state ANDed with the encoder's pointer compare
set from_output [get_ports {push_ready flush}]
set_input_delay -max $light_share -clock clk $from_output
set_input_delay -min $flop_launch_min -clock clk $from_output

# Column data leave the matrices' 32-to-1 column multiplexers, whose selects
# fan out to every row
set from_matrix [get_ports {rd_data* low_data*}]
set_input_delay -max $share -clock clk $from_matrix
set_input_delay -min $flop_launch_min -clock clk $from_matrix

# Every output enters logic before a flop: the column selects drive the
# matrices' multiplexers, the beats the output stage's buffer write and
# pointers, and busy and done the encoder's stage flags
set_output_delay -max $share -clock clk [all_outputs]
set_output_delay -min $flop_capture_min -clock clk [all_outputs]
