# QPP address unit of the decoder, one lane per engine of a segment
export DESIGN_NAME = mct_qpp_agu

include $(dir $(DESIGN_CONFIG))../block.mk

# Every segment of the decoder (4 of 4 engines in the large build, 2 of 2 in the small
# one) has its own read, parity and write units, so the lane count follows
# pack_segments in mct_pkg rather than the engine count
MCT_SEGMENT_LANES := $(shell echo $$(( $(MCT_NUM_SISO) / ($(MCT_NUM_SISO) >= 16 ? 4 : 2) )))
export VERILOG_TOP_PARAMS = Lanes $(MCT_SEGMENT_LANES)
