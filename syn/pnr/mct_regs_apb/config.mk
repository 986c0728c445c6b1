# APB decode, read multiplexer and glue flops of the register file
export DESIGN_NAME = mct_regs_apb

# The small register file units missed hold by a few ps without a margin
export HOLD_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO) NumQueues $(MCT_NUM_QUEUES) \
  AxiDataW $(MCT_AXI_DATA_W)
