# One scatter lane network of the boundary store, as the store instantiates it
export DESIGN_NAME = mct_lane_net

include $(dir $(DESIGN_CONFIG))../block.mk

# The same module serves both kinds, so the work folder and constraints are this unit's own
export DESIGN_NICKNAME = mct_bnd_store_scatter
export SDC_FILE = $(MCT_ROOT)/syn/pnr/mct_bnd_store_scatter/constraint.sdc

# Segments follow pack_segments in mct_pkg. A value is the eight 10-bit state
# metrics, but the large build's network (25,000 cells after synthesis) is laid
# out with four of them, so that its route stays under 9 GB. The data bits are
# copies of one slice behind the same selects, and the selects keep their size.
MCT_SEGMENTS := $(shell echo $$(( $(MCT_NUM_SISO) >= 16 ? 4 : 2 )))
MCT_NET_WIDTH := $(if $(filter large,$(BUILD)),40,80)
export VERILOG_TOP_PARAMS = N $(MCT_NUM_SISO) Segments $(MCT_SEGMENTS) GroupLogW 2 \
  Width $(MCT_NET_WIDTH) Scatter 1
