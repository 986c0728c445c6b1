# One plane (buffer, half and half the banks) of the hard-decision store
export DESIGN_NAME = mct_iter_hd_plane

# The read data flops drive their ports directly, and the sequencer's first
# route missed the BC hold budget on such outputs by 3 ps, so hold is
# repaired with some margin
export HOLD_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk

# The eight planes differ only in the buffer their write ports compare with,
# so the plane of buffer 0 is laid out for all of them
export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO) Buffer 0
