# Output buffer and write requests of the encoder, 320 MHz, units of ps
current_design mct_enc_output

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

# Beats leave the selection stage's packer, a shift of the kept bits into the
# beat under construction, and the valid waits on its fill compare
set from_packer [get_ports {push_valid push_data* push_strb* push_last}]
set_input_delay -max $share -clock clk $from_packer
set_input_delay -min $flop_launch_min -clock clk $from_packer

# The beat count of a job is E rounded up to whole beats, an add and shift on
# the table field
set_input_delay -max $share -clock clk [get_ports start_beats*]
set_input_delay -min $flop_launch_min -clock clk [get_ports start_beats*]

# Start comes from the encoder's stage flags, the address is a table field
# behind the stage pointer's select, and the stop is the context unit's abort
# flop for the job's slot ORed with the job's error flag
set from_table [get_ports {start start_addr* job_stop}]
set_input_delay -max $light_share -clock clk $from_table
set_input_delay -min $flop_launch_min -clock clk $from_table

# The request ready is the inverted busy flop of the DMA's write splitter, and
# the beat ready combines its write order FIFO, client compare and W slice
set_input_delay -max $flop_launch_max -clock clk [get_ports dma_enc_out_req_ready]
set_input_delay -min $flop_launch_min -clock clk [get_ports dma_enc_out_req_ready]
set_input_delay -max $light_share -clock clk [get_ports dma_enc_out_ready]
set_input_delay -min $flop_launch_min -clock clk [get_ports dma_enc_out_ready]

# Every output enters logic before a flop: the packer's handshake in the
# selection stage, the encoder's stage flags and the DMA's write splitter and
# beat take
set_output_delay -max $share -clock clk [all_outputs]
set_output_delay -min $flop_capture_min -clock clk [all_outputs]
