# Read clients of rate recovery, 320 MHz, units of ps
current_design mct_rr_fetch

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The back job's flag is a flop, and the HARQ-in address and beat counts are
# registers of the job sequence
mct_input_delay $flop_launch_max [get_ports hout_back]
mct_input_delay $light_share [get_ports {hin_addr* kw_beats* k0_beat* k0_partial}]

# Starts, stops and the front load are pass logic of the job sequence, which
# also picks the LLR address and E of the front or the next job
mct_input_delay $share [get_ports {front_load stop next_stop llr_stop llr_next llr_start
  hin_start llr_addr* e*}]

# Readies, beats and responses leave the DMA master's read buffers and slices
mct_input_delay $light_share [get_ports {dma_rr_llr_* dma_rr_hin_*}]

# The walk and the duo-binary store take beats under their own pass logic
mct_input_delay $share [get_ports {llr_ready hin_ready}]

# Requests and readies enter the DMA master's read splitter and buffers,
# beats the walk and the store, and the status the job sequence
mct_output_delay $share [all_outputs]
