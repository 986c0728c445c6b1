# Register file and queue manager
export DESIGN_NAME = mct_regs_queues

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO) NumQueues $(MCT_NUM_QUEUES) \
  AxiDataW $(MCT_AXI_DATA_W)
