# Boundary store of the decoder, whole, with one register file macro per bank
export DESIGN_NAME = mct_bnd_store

include $(dir $(DESIGN_CONFIG))../block.mk

# The large build's store has 165,692 cells in whole-design synthesis, 56,260 of
# them outside its lane networks, so it is laid out at the small build's size
# (4 engines, 2 segments) and its networks at full size as mct_bnd_store_gather
# and mct_bnd_store_scatter
MCT_BND_SISO := $(if $(filter large,$(BUILD)),4,$(MCT_NUM_SISO))
export VERILOG_TOP_PARAMS = NumSiso $(MCT_BND_SISO)
