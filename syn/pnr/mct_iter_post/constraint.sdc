# Post unit of iteration control, 320 MHz, units of ps
current_design mct_iter_post

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The hard-decision store registers both buffers of the word it reads
mct_input_delay $flop_launch_max [get_ports rd_data*]

# A job is the commit's report or the job of the context that wins the
# grant, picked by a priority chain over the contexts' requests
mct_input_delay $share [get_ports {push push_job*}]

# The request ready is the inverted busy flop of the DMA master's write
# splitter, and the beat ready and write responses leave its write order
# FIFO, client compare and slices
mct_input_delay $flop_launch_max [get_ports dma_dec_out_req_ready]
mct_input_delay $light_share [get_ports {dma_dec_out_ready dma_dec_out_rsp_valid
  dma_dec_out_rsp_resp*}]

# The read word picks one of the store's words before its read flops. Ready,
# holds and verdicts go into the grant chain and the contexts' next-state
# logic, results into the context unit's retire logic and the output stream
# into the DMA master's handshakes.
mct_output_delay $share [all_outputs]
