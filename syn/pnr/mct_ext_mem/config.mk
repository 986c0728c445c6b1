# Extrinsic banks of the decoder, two halves of one register file macro per engine
export DESIGN_NAME = mct_ext_mem

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO)
