# Stream store of duo-binary jobs in rate recovery
export DESIGN_NAME = mct_rr_db_fill

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The buffer write ports give about 1,800 pins (small build) to 1,950
# (large) on a few hundred square microns of cells, so the die is sized for
# the pins
export CORE_UTILIZATION = 15
