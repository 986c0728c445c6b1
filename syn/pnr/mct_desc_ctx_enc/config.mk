# Encode job table of the context unit
export DESIGN_NAME = mct_desc_ctx_enc

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumQueues $(MCT_NUM_QUEUES)
