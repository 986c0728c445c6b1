# Decode job table of the context unit, with the shadow contexts and the rate recovery and decoder handshakes
export DESIGN_NAME = mct_desc_ctx_jobs

include $(dir $(DESIGN_CONFIG))../block.mk

# Laid out with 2 of its 8 slots, because the whole table (about 47,500 cells)
# would need over 15 GB to route. Every slot is the same logic, and the slot
# selects are the paths that get shorter.
export VERILOG_TOP_PARAMS = NumQueues $(MCT_NUM_QUEUES) Slots 2
