# One SISO engine, the same in both builds
export DESIGN_NAME = mct_siso

# The alpha buffers' write address pins ask for 50 ps of hold and sit on a
# clock branch of their own, and routing took more than the hold repair
# before it left, so we repair hold with some margin
export HOLD_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk
