# HARQ-out write client of rate recovery, 320 MHz, units of ps
current_design mct_rr_hout_write

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The back job's flag is a flop, and the job values are registers of the
# job sequence and the back job
mct_input_delay $flop_launch_max [get_ports hout_back]
mct_input_delay $light_share [get_ports {stream addr* kw_beats* k0_beat* k0_partial k0_lane*}]

# Start, stop and the front load are pass commands of the job sequence, and
# stop picks the back job's error flags or the job sequence's halt
mct_input_delay $share [get_ports {start stop front_load}]

# Beats leave the head of the walk's output FIFO
mct_input_delay $light_share [get_ports {beat_valid beat_data*}]

# The request ready is the inverted busy flop of the DMA master's write
# splitter, and the beat ready and write responses leave its write order
# FIFO, client compare and slices
mct_input_delay $flop_launch_max [get_ports dma_rr_hout_req_ready]
mct_input_delay $light_share [get_ports {dma_rr_hout_ready dma_rr_hout_rsp_valid
  dma_rr_hout_rsp_resp*}]

# Requests and beats enter the DMA master's write splitter, the ready the
# walk's FIFO pop, and the status the job sequence's pass logic
mct_output_delay $share [all_outputs]
