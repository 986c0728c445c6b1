# Post unit of iteration control: stop checks, CRC, output writes and block results
export DESIGN_NAME = mct_iter_post

# The job, verdict and output stream registers drive their ports directly,
# and the sequencer's first route missed the BC hold budget on such outputs
# by 3 ps, so hold is repaired with some margin
export HOLD_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO) AxiDataW $(MCT_AXI_DATA_W)
