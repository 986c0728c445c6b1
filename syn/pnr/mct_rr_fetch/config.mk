# LLR and HARQ-in read clients of rate recovery, with their prefetch FIFOs
export DESIGN_NAME = mct_rr_fetch

include $(dir $(DESIGN_CONFIG))../block.mk

# At the large build's 256-bit beats the prefetch FIFOs take the unit to
# 47,030 cells in whole-design synthesis, so it is laid out at the small
# build's 128-bit beats (26,227 cells) in both builds
export VERILOG_TOP_PARAMS = AxiDataW 128
