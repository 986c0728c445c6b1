# Descriptor and context unit, 320 MHz, units of ps
current_design mct_desc_ctx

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

# Ring settings, the live tables, abort and flush are register file flops
set from_flops [get_ports {regs_ctx_enable* regs_ctx_sq_* regs_ctx_abort*
  regs_ctx_flush* regs_ctx_crc_poly* regs_ctx_colperm*}]
set_input_delay -max $flop_launch_max -clock clk $from_flops
set_input_delay -min $flop_launch_min -clock clk $from_flops

# The accept comes from the weighted round-robin grant, and the descriptor
# request ready from the DMA's read arbiter
set from_arbiters [get_ports {regs_ctx_accept_* ctx_regs_cpl_ready dma_ctx_desc_req_ready}]
set_input_delay -max $share -clock clk $from_arbiters
set_input_delay -min $flop_launch_min -clock clk $from_arbiters

# Descriptor beats leave the DMA's read buffer, and the handshakes and results
# of the buffer pool, rate recovery, decoder and encoder are flops or pass a
# gate or two on the way
set from_units [get_ports {dma_ctx_desc_valid dma_ctx_desc_data* dma_ctx_desc_last
  dma_ctx_desc_resp* cb_ctx_* rr_ctx_* dec_ctx_* enc_ctx_*}]
set_input_delay -max $light_share -clock clk $from_units
set_input_delay -min $flop_launch_min -clock clk $from_units

# Every output enters logic of its receiver before a flop: the register
# file's acceptance and completion rings, the DMA's read arbiter, the pool's
# allocator and the job handshakes of rate recovery, decoder and encoder
set_output_delay -max $share -clock clk [all_outputs]
set_output_delay -min $flop_capture_min -clock clk [all_outputs]
