# Stream store of duo-binary jobs in rate recovery
export DESIGN_NAME = mct_rr_db_fill

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)
