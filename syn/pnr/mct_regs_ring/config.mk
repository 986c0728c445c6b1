# Queue registers and ring indices of the register file
export DESIGN_NAME = mct_regs_ring

# The access error path from pstrb to the error output missed setup by 1.8 ps after routing
export SETUP_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumQueues $(MCT_NUM_QUEUES)
