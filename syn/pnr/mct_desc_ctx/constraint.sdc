# Descriptor and context unit, 320 MHz, units of ps
current_design mct_desc_ctx

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Ring settings, the live tables, abort and flush are register file flops
set from_flops [get_ports {regs_ctx_enable* regs_ctx_sq_* regs_ctx_abort*
  regs_ctx_flush* regs_ctx_crc_poly* regs_ctx_colperm*}]
mct_input_delay $flop_launch_max $from_flops

# The accept comes from the weighted round-robin grant, and the descriptor
# request ready from the DMA's read arbiter
set from_arbiters [get_ports {regs_ctx_accept_* ctx_regs_cpl_ready dma_ctx_desc_req_ready}]
mct_input_delay $share $from_arbiters

# Descriptor beats leave the DMA's read buffer, and the handshakes and results
# of the buffer pool, rate recovery, decoder and encoder are flops or pass a
# gate or two on the way
set from_units [get_ports {dma_ctx_desc_valid dma_ctx_desc_data* dma_ctx_desc_last
  dma_ctx_desc_resp* cb_ctx_* rr_ctx_* dec_ctx_* enc_ctx_*}]
mct_input_delay $light_share $from_units

# Every output enters logic of its receiver before a flop: the register
# file's acceptance and completion rings, the DMA's read arbiter, the pool's
# allocator and the job handshakes of rate recovery, decoder and encoder
mct_output_delay $share [all_outputs]
