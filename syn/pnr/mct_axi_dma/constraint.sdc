# AXI4 DMA master between the clients and the top-level AXI port, 320 MHz, units of ps
current_design mct_axi_dma

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The AXI port is taken to be registered on the far side, as in the
# whole-design constraints
set axi_inputs [get_ports {m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp*
  m_axi_bvalid m_axi_arready m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast m_axi_rvalid}]
mct_input_delay $light_share $axi_inputs
set axi_outputs [get_ports {m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize*
  m_axi_awburst* m_axi_awcache* m_axi_awprot* m_axi_awvalid m_axi_wdata* m_axi_wstrb*
  m_axi_wlast m_axi_wvalid m_axi_bready m_axi_arid* m_axi_araddr* m_axi_arlen*
  m_axi_arsize* m_axi_arburst* m_axi_arcache* m_axi_arprot* m_axi_arvalid m_axi_rready}]
mct_output_delay $light_share $axi_outputs

# Requests and write beats come from request flops and output FIFO heads of
# the clients, some behind a gate or a head select (encoder output, HARQ
# write-back), and the read ready from prefetch-full flags
set client_inputs [get_ports clients_dma_*]
mct_input_delay $light_share $client_inputs

# Readies, read beats and write responses go into the clients' beat and
# request handshakes, which move FIFO pointers and counters in the same cycle
set client_outputs [get_ports {dma_clients_*}]
mct_output_delay $share $client_outputs

# The idle flag is a flop, read by the register file's status logic
mct_output_delay $share [get_ports dma_regs_idle]
