# One SISO engine, the same in both builds
export DESIGN_NAME = mct_siso

include $(dir $(DESIGN_CONFIG))../block.mk
