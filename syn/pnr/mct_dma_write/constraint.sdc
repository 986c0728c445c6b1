# Write engine of the DMA master, 320 MHz, units of ps
current_design mct_dma_write

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# AXI write channels, registered on the far side
mct_input_delay $light_share [get_ports {m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp*
  m_axi_bvalid}]
mct_output_delay $light_share [get_ports {m_axi_awaddr* m_axi_awlen* m_axi_awvalid m_axi_wdata*
  m_axi_wstrb* m_axi_wlast m_axi_wvalid m_axi_bready}]

# Requests come from request flops of the clients, and write beats from
# their output FIFO heads, some behind a gate or a head select (encoder
# output, HARQ write-back)
mct_input_delay $light_share [get_ports clients_dma_wr_*]

# Readies and write responses go into the clients' beat and request
# handshakes, which move FIFO pointers and counters in the same cycle
mct_output_delay $share [get_ports dma_clients_wr_*]

# The idle flag meets the read engine's and the client requests in an AND
# before the idle flop of the DMA master
mct_output_delay $light_share [get_ports idle]
