# Write engine of the DMA master, with its splitters, burst order lists and beat slices
export DESIGN_NAME = mct_dma_write

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The engine has no macros and a tree of a mid-sized block, so it keeps the
# shared utilization and clock insertion figures. The master's own figures
# would pad each of the few hundred W channel outputs for hold.
