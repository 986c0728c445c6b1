# Job sequence and column tables of rate recovery
export DESIGN_NAME = mct_rr_job_seq

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)
