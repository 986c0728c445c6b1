# Decode job table of the context unit, with the shadow contexts and the rate recovery and decoder handshakes
export DESIGN_NAME = mct_desc_ctx_jobs

include $(dir $(DESIGN_CONFIG))../block.mk

# Laid out with 2 of its 8 slots, because the whole table (about 47,500 cells)
# would need over 15 GB to route. Every slot is the same logic, and the slot
# selects are the paths that get shorter.
#
# With 2 slots the context bench's abort_waiting test times out on the netlist,
# as it does on the RTL at that size. Slots are freed in order, so a job stuck
# ahead in rate recovery keeps the aborted queue's later jobs out of the table.
export VERILOG_TOP_PARAMS = NumQueues $(MCT_NUM_QUEUES) Slots 2
