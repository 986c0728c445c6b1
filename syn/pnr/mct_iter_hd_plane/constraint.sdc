# One plane of the hard-decision store, 320 MHz, units of ps
current_design mct_iter_hd_plane

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Decision bits, words and row indices leave the w3 flops and the write
# network's output flops of the decoder
mct_input_delay $flop_launch_max [get_ports {wr_bit* wr_word* wr_index*}]

# A write enable is the network's valid flop gated by the half of the bank's
# owner, and the read enable compares the reader's FIFO fill
mct_input_delay $light_share [get_ports {wr_en* rd_en}]

# The read word is the reader's word counter
mct_input_delay $flop_launch_max [get_ports rd_word*]

# The buffer of a bank is the status of its segment's owner, decoded from the
# context status and group size flops of iteration control
mct_input_delay $share [get_ports wr_buffer*]

# Read data leave the plane's own flops for the reader's rotate and compare
mct_output_delay $share [all_outputs]
