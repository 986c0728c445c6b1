# Iteration control of one block context, its sequencer included
export DESIGN_NAME = mct_iter_block

include $(dir $(DESIGN_CONFIG))../block.mk

# Context 0 is laid out because its group can span every segment, the widest
# engine decode of the contexts
export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO) Context 0
