# Staging RAM of the encoder and the row copy, 320 MHz, units of ps
current_design mct_enc_staging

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

# The matrix writes and the last flag are the trellis stage's output flops
set from_trellis [get_ports {mat_wr*}]
set_input_delay -max $flop_launch_max -clock clk $from_trellis
set_input_delay -min $flop_launch_min -clock clk $from_trellis

# Both starts come from the encoder's stage flags, and the row counts are
# table flops behind the two-entry select of the stage pointer
set from_table [get_ports {wr_start wr_rows* copy_start copy_rows*}]
set_input_delay -max $light_share -clock clk $from_table
set_input_delay -min $flop_launch_min -clock clk $from_table

# Every output enters logic before a flop. The row number is decoded into the
# write enables of 193 matrix rows, and each data bit fans out to the same bit
# of every row, so neither is a plain flop input. Busy and done go to the
# encoder's stage flags.
set_output_delay -max $share -clock clk [all_outputs]
set_output_delay -min $flop_capture_min -clock clk [all_outputs]
