# Output buffer and write requests of the encoder
export DESIGN_NAME = mct_enc_output

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)
