# LLR and HARQ-in read clients of rate recovery, with their prefetch FIFOs
export DESIGN_NAME = mct_rr_fetch

include $(dir $(DESIGN_CONFIG))../block.mk

# At the large build's 256-bit beats the prefetch FIFOs take the unit to
# 47,724 cells, and their 16 x 257-bit array is over the flow's 4,096-bit
# memory limit, so it is laid out at the small build's 128-bit beats
# (25,011 cells) in both builds
export VERILOG_TOP_PARAMS = AxiDataW 128
