# Head prefetch of the context unit, with the descriptor request and beat assembly
export DESIGN_NAME = mct_desc_ctx_fetch

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumQueues $(MCT_NUM_QUEUES) AxiDataW $(MCT_AXI_DATA_W)
