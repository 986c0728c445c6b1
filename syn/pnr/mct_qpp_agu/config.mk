# QPP address unit of the decoder, one lane per engine of the build
export DESIGN_NAME = mct_qpp_agu

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = Lanes $(MCT_NUM_SISO)
