# Pass, window and step sequencer of one block context, the same in both builds
export DESIGN_NAME = mct_iter_seq

include $(dir $(DESIGN_CONFIG))../block.mk
