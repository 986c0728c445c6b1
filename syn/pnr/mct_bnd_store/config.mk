# Boundary store of the decoder, whole, with one register file macro per bank
export DESIGN_NAME = mct_bnd_store

# Hold margin as for the other blocks with macros
export HOLD_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk

# The store of the small build (4 engines) has 27,377 cells after synthesis, about
# 10 GB of detailed routing, so both builds lay it out at 2 engines and 2 segments
# (13,846 cells). The lane networks are laid out on their own as
# mct_bnd_store_gather and mct_bnd_store_scatter.
export VERILOG_TOP_PARAMS = NumSiso 2
