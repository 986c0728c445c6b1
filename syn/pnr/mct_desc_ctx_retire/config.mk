# Completion order and retire of the context unit
export DESIGN_NAME = mct_desc_ctx_retire

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumQueues $(MCT_NUM_QUEUES)
