# Post unit of iteration control: stop checks, CRC, output writes and block results
export DESIGN_NAME = mct_iter_post

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO) AxiDataW $(MCT_AXI_DATA_W)
