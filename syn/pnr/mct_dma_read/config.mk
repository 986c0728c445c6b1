# Read engine of the DMA master, with its splitters, burst lists and read buffers
export DESIGN_NAME = mct_dma_read

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# Flow settings and clock insertion figures of the whole DMA master, whose
# read buffer macros set the depth of its clock tree
export CORE_UTILIZATION = 35
export MCT_CLOCK_INSERTION_WC = 355
export MCT_CLOCK_INSERTION_BC = 260
ifeq ($(BUILD),small)
  export MCT_CLOCK_INSERTION_BC = 180
  export HOLD_SLACK_MARGIN ?= 20
endif
