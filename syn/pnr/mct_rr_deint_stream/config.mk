# One stream of the rate recovery deinterleave
export DESIGN_NAME = mct_rr_deint_stream

include $(dir $(DESIGN_CONFIG))../block.mk

# At 16 engines the chunk and bank selects take a stream to 27,159
# cells, so it is laid out at the small build's 4 engines in both builds.
# Stream 0 carries the filler, stream 2 the carried column instead.
export VERILOG_TOP_PARAMS = NumSiso 4 Stream 0
