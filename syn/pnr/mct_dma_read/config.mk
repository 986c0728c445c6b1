# Read engine of the DMA master, with its splitters, burst lists and read buffers
export DESIGN_NAME = mct_dma_read

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The read buffer macros need room around them
export CORE_UTILIZATION = 35

# Ports are budgeted against the engine's own clock tree. Its routed tree in
# the large build clocks flops and macros from 242 to 328 ps at WC and from
# 153 to 199 ps at BC, far earlier than the whole master's (355 and 260 ps).
# With the master's BC figure every output flop had to hold its data past the
# engine's own clock edge, and 43 AXI address outputs missed hold by up to
# 18 ps after routing although CTS repair had passed them. We take the
# smallest routed latencies, rounded down, and keep a 20 ps hold margin for
# the input paths that now need padding.
export MCT_CLOCK_INSERTION_WC = 240
export MCT_CLOCK_INSERTION_BC = 150
export HOLD_SLACK_MARGIN ?= 20

# The small build has not been laid out alone. It keeps the small master's figures.
ifeq ($(BUILD),small)
  export MCT_CLOCK_INSERTION_WC = 355
  export MCT_CLOCK_INSERTION_BC = 180
endif
