# AXI4 DMA master with its read and write clients
export DESIGN_NAME = mct_axi_dma

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The read buffer macros need room around them
export CORE_UTILIZATION = 35

# Port budgets against the block's own clock tree, because the shared figures
# left CTS with more hold violations than the buffer limit allows. The WC
# figure and the large build's BC figure are the smallest network latencies
# after CTS (syn/pnr/insertion.tcl).
export MCT_CLOCK_INSERTION_WC = 355
export MCT_CLOCK_INSERTION_BC = 260

# With the CTS figure, a flop that drives an output directly passes hold
# repair and then misses by up to 24 ps once the routed tree clocks it 70 ps
# earlier. The small build therefore takes the BC latency at which its routed
# tree clocks the flop behind dma_clients_wr_rsp_valid[0] (181.6 ps), rounded
# down. The large build keeps 260 ps, because
# a lower figure moves every input's minimum delay too, and its hold repair
# then stopped at the buffer limit in CTS.
# With that figure the small build's second attempt still missed hold by 3.6 ps on a read
# buffer's pointer flop into its macro's read address, where the routed tree clocks the
# macro 76 ps after the flop, so its hold repair keeps a 20 ps margin.
ifeq ($(BUILD),small)
  export MCT_CLOCK_INSERTION_BC = 180
  export HOLD_SLACK_MARGIN ?= 20
endif
