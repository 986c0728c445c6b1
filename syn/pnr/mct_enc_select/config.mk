# Bit selection and beat packing of the encoder
export DESIGN_NAME = mct_enc_select

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The low column ports and the matrix read bus give 4,297 pins, more than the
# edge of a die at the default utilization can place
export CORE_UTILIZATION = 38
