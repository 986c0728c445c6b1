# Read engine of the DMA master, 320 MHz, units of ps
current_design mct_dma_read

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# AXI read channels, registered on the far side
mct_input_delay $light_share [get_ports {m_axi_arready m_axi_rid* m_axi_rdata* m_axi_rresp*
  m_axi_rlast m_axi_rvalid}]
mct_output_delay $light_share [get_ports {m_axi_arid* m_axi_araddr* m_axi_arlen* m_axi_arvalid
  m_axi_rready}]

# Requests come from request flops of the clients, the read ready from their
# prefetch-full flags
mct_input_delay $light_share [get_ports clients_dma_rd_*]

# Readies and read beats go into the clients' beat and request handshakes,
# which move FIFO pointers and counters in the same cycle
mct_output_delay $share [get_ports dma_clients_rd_*]

# The idle flag meets the write engine's and the client requests in an AND
# before the idle flop of the DMA master
mct_output_delay $light_share [get_ports idle]
