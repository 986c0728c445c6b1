# AXI4 DMA master with its read and write clients
export DESIGN_NAME = mct_axi_dma

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The read buffer macros need room around them
export CORE_UTILIZATION = 35
