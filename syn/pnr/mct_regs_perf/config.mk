# Performance counters of the register file
export DESIGN_NAME = mct_regs_perf

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO)
