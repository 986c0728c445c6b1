# Bit selection and beat packing of the encoder
export DESIGN_NAME = mct_enc_select

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The low column ports and the matrix read bus give 4,297 pins, more than the
# edge of a die at the default utilization can place
export CORE_UTILIZATION = 38

# Cells spread below the default density, because the detailed route of a
# denser placement left thousands of M2 and M3 spacing violations with no
# global congestion
export PLACE_DENSITY = 0.45
