# Descriptor fetch, validation, job tables and completion retire
export DESIGN_NAME = mct_desc_ctx

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO) NumQueues $(MCT_NUM_QUEUES) \
  AxiDataW $(MCT_AXI_DATA_W)
