# Head prefetch of the context unit, 320 MHz, units of ps
current_design mct_desc_ctx_fetch

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Ring bases and sizes are register file flops, and the queue heads are flops
# of the context unit. The fetch wish compares them with the ring tails.
mct_input_delay $flop_launch_max [get_ports {regs_ctx_sq_base* regs_ctx_sq_size_log2* sq_head*}]
mct_input_delay $light_share [get_ports fetch_want*]

# The request ready comes from the DMA's read arbiter, and descriptor beats
# leave its read buffer
mct_input_delay $share [get_ports dma_ctx_desc_req_ready]
mct_input_delay $light_share [get_ports {dma_ctx_desc_valid dma_ctx_desc_data* dma_ctx_desc_last
  dma_ctx_desc_resp*}]

# The validation stage takes a descriptor while its state is idle
mct_input_delay $light_share [get_ports fetched_ready]

# Every output enters logic before a flop: the head states of the context
# unit, the DMA's read arbiter and read buffer, and the validation stage
mct_output_delay $share [all_outputs]
