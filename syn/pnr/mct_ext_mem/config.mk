# Extrinsic banks of the decoder, two halves of register file macros per engine
export DESIGN_NAME = mct_ext_mem

# The ports drive the macro pins through no logic, and the macros ask for
# about 50 ps of hold. The small build's code block buffer missed hold by
# 12.7 ps after routing with a 20 ps margin, so we repair with 30 ps.
export HOLD_SLACK_MARGIN ?= 30

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO)

# Banks in pairs with channels for the cells, as for the code block buffer. At
# 35 % the large build's die (51,598 um2) took 12,371 hold buffers in CTS for 1,824
# endpoints and its detailed route passed 11.5 GB within the first pass, so the
# die is smaller, which also shortens the clock tree that the buffers make up for.
# At 45 % the placement script's arithmetic leaves channels of 2.1 um (large)
# and 4.0 um (small). No layout has run at 45 % yet.
export CORE_UTILIZATION = 45
export MACRO_PLACEMENT_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/macro_placement.tcl

# About 1,100 cells face 1,792 timed macro input pins in the large build, so
# hold repair needs far more buffers than the resizer's default limit of 20 %
# of the instances
export MCT_MAX_BUFFER_PERCENT = 100
export PRE_CTS_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/repair_buffers.tcl

# The tree to 128 macro clock pins (96 in the small build) is far deeper than the
# shared figures, so the ports are budgeted against its smallest latencies in a
# CTS trial (insertion.tcl on 4_cts.odb of a run with SKIP_CTS_REPAIR_TIMING=1,
# placement parasitics, rounded down): 417.4 ps at WC and 279.3 ps at BC, and
# 392.9 and 260.7 ps in the small build
ifeq ($(BUILD),large)
  export MCT_CLOCK_INSERTION_WC = 415
  export MCT_CLOCK_INSERTION_BC = 275
else
  export MCT_CLOCK_INSERTION_WC = 390
  export MCT_CLOCK_INSERTION_BC = 260
endif
