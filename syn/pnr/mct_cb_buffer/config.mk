# Code block buffer, 6S banks in register file macros
export DESIGN_NAME = mct_cb_buffer

# The macros' write pins ask for 50 ps of hold and the ports drive them
# through little logic, so we repair hold with some margin
export HOLD_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO)

# The macros take most of the core and need channels between them
export CORE_UTILIZATION = 35

# The macro placer packs the banks with halos touching, so every cell sits
# outside the array and the clock leaves reach the macros over long wires
# (280 ps of skew at BC). We place them in pairs with channels for the cells.
export MACRO_PLACEMENT_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/macro_placement.tcl

# Smaller register clusters take the skew from 231 to 169 ps at BC
export CTS_CLUSTER_DIAMETER = 25
export CTS_CLUSTER_SIZE = 10

# The clock spans 96 macro pins of 25 fF and the flops beside them over the
# whole die, so our own tree is far deeper than the shared figures. Ports are
# budgeted against its smallest latencies in a CTS trial of the small build
# (389.2 ps at WC and 271.6 ps at BC, placement parasitics, rounded down), as
# for the DMA master. The large build has its own figures below.
export MCT_CLOCK_INSERTION_WC = 385
export MCT_CLOCK_INSERTION_BC = 270

# Even so the inputs reach sinks that the tree clocks up to 170 ps later at BC
# and 220 ps later at WC, and the hold repair of the small build in CTS took
# 7,725 buffers, over the resizer's default limit of 20 % of the instances
export MCT_MAX_BUFFER_PERCENT = 60
export PRE_CTS_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/repair_buffers.tcl

# The large build's tree is deeper. A CTS trial (insertion.tcl on 4_cts.odb of a
# run with SKIP_CTS_REPAIR_TIMING=1) gave 493.0 to 821.7 ps at WC and 351.9 to
# 619.1 ps at BC, with the macros' clock pins at 530 to 655 ps (WC), so its ports
# are budgeted against those smallest figures, rounded down. The small build
# missed hold by 12.7 ps after routing with a 20 ps repair margin, so the margin
# is 40 ps, and about 13,600 macro input pins face the ports.
ifeq ($(BUILD),large)
  export MCT_CLOCK_INSERTION_WC = 490
  export MCT_CLOCK_INSERTION_BC = 350
  export HOLD_SLACK_MARGIN = 40
  export MCT_MAX_BUFFER_PERCENT = 100
endif
