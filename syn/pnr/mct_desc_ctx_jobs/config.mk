# Decode job table of the context unit, with the shadow contexts and the rate recovery and decoder handshakes
export DESIGN_NAME = mct_desc_ctx_jobs

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumQueues $(MCT_NUM_QUEUES)
