# HARQ-out write client of rate recovery
export DESIGN_NAME = mct_rr_hout_write

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)
