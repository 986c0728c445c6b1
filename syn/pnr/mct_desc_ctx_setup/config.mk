# Job setup of the context unit: rows, parallelism, windows and QPP seeds
export DESIGN_NAME = mct_desc_ctx_setup

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO)
