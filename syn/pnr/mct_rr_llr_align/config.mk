# LLR byte aligner of the rate recovery walk
export DESIGN_NAME = mct_rr_llr_align

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)
