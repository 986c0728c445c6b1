# Completion writer of the queue manager, 320 MHz, units of ps
current_design mct_regs_cpl

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Completions and their code come from the context unit's retire flops
mct_input_delay $flop_launch_max [get_ports {ctx_regs_cpl_valid ctx_regs_cpl_queue* ctx_regs_cpl[*]
  ctx_regs_cpl_code}]

# Ring base, size and write index are flops of the ring unit
mct_input_delay $flop_launch_max [get_ports {cq_base* cq_size_log2* cq_write_index*}]

# The DMA's write response is a flop, and its readies come from its write
# order FIFO and beat slice
mct_input_delay $flop_launch_max [get_ports dma_regs_cpl_rsp_*]
mct_input_delay $light_share [get_ports {dma_regs_cpl_req_ready dma_regs_cpl_ready}]

# The ready goes into the context unit's retire handshake, and the taken
# record into the ring unit's write index. The requests, data and written
# records are flops, read by the DMA's write arbiter and by the ring,
# statistics and interrupt units. Idle joins the register file's quiescent
# flag.
mct_output_delay $share [all_outputs]
