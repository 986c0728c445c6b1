# One array of the rate recovery walk's bank side
export DESIGN_NAME = mct_rr_walk_array

include $(dir $(DESIGN_CONFIG))../block.mk

# Array 0 takes every lane of a beat, arrays 1 and 2 only half of them, so
# its lane select is the widest of the three
export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W) Array 0
