# Pass, window and step sequencer of one block context, the same in both builds
export DESIGN_NAME = mct_iter_seq

# The issue flops drive their outputs through one inverter, and the first
# route missed the BC hold budget on them by 3 ps, so hold is repaired with
# some margin
export HOLD_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk
