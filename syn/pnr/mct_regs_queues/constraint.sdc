# Register file and queue manager, 320 MHz, units of ps
current_design mct_regs_queues

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# APB and the interrupt are top-level ports, taken to be registered on the far
# side as in the whole-design constraints
set apb_inputs [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot*}]
mct_input_delay $light_share $apb_inputs
set apb_outputs [get_ports {pready prdata* pslverr irq}]
mct_output_delay $light_share $apb_outputs

# Queue heads, completions and the DMA idle and write response are flops of
# the context unit and the DMA
set from_flops [get_ports {ctx_regs_sq_head* ctx_regs_head_class* ctx_regs_cpl_valid
  ctx_regs_cpl_queue ctx_regs_cpl dma_regs_idle dma_regs_cpl_rsp_*}]
mct_input_delay $flop_launch_max $from_flops

# Head valid, fetch busy, room and idle are state compares and ANDs in the
# context unit, the decoder's fence and performance strobes are gated flags,
# and the DMA readies come from its write order FIFO and beat slice
set from_logic [get_ports {ctx_regs_head_valid* ctx_regs_fetch_busy* ctx_regs_room_*
  ctx_regs_idle dec_regs_* dma_regs_cpl_req_ready dma_regs_cpl_ready}]
mct_input_delay $light_share $from_logic

# Every other output enters logic before a flop: acceptance and prefetch in
# the context unit, the fence compare in iteration control and the DMA's
# write arbiter
set to_logic [get_ports {regs_* ctx_regs_cpl_ready}]
mct_output_delay $share $to_logic
