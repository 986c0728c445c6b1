# Output buffer and write requests of the encoder, 320 MHz, units of ps
current_design mct_enc_output

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Beats leave the selection stage's packer, a shift of the kept bits into the
# beat under construction, and the valid waits on its fill compare
set from_packer [get_ports {push_valid push_data* push_strb* push_last}]
mct_input_delay $share $from_packer

# The beat count of a job is E rounded up to whole beats, an add and shift on
# the table field
mct_input_delay $share [get_ports start_beats*]

# Start comes from the encoder's stage flags, the address is a table field
# behind the stage pointer's select, and the stop is the context unit's abort
# flop for the job's slot ORed with the job's error flag
set from_table [get_ports {start start_addr* job_stop}]
mct_input_delay $light_share $from_table

# The request ready is the inverted busy flop of the DMA's write splitter, and
# the beat ready combines its write order FIFO, client compare and W slice
mct_input_delay $flop_launch_max [get_ports dma_enc_out_req_ready]
mct_input_delay $light_share [get_ports dma_enc_out_ready]

# Every output enters logic before a flop: the packer's handshake in the
# selection stage, the encoder's stage flags and the DMA's write splitter and
# beat take
mct_output_delay $share [all_outputs]
