# AXI4 DMA master with its read and write clients
export DESIGN_NAME = mct_axi_dma

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The read buffer macros need room around them
export CORE_UTILIZATION = 35

# Port budgets against the block's own clock tree (smallest network latency
# after CTS, syn/pnr/insertion.tcl), because the shared figures left CTS with
# more hold violations than the buffer limit allows
export MCT_CLOCK_INSERTION_WC = 355
export MCT_CLOCK_INSERTION_BC = 260
