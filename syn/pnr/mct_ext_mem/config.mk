# Extrinsic banks of the decoder, two halves of register file macros per engine
export DESIGN_NAME = mct_ext_mem

# The ports drive the macro pins through no logic, and the macros ask for
# about 50 ps of hold. The code block buffer's routed hold came out 33 ps
# below its estimate after global route, so we repair with a margin of 30 ps.
export HOLD_SLACK_MARGIN ?= 30

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO)

# Banks in pairs with channels for the cells, as for the code block buffer
export CORE_UTILIZATION = 35
export MACRO_PLACEMENT_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/macro_placement.tcl

# About 1,100 cells face some 1,800 macro input pins, so hold repair needs far
# more buffers than the resizer's default limit of 20 % of the instances
export MCT_MAX_BUFFER_PERCENT = 100
export PRE_CTS_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MCT_ROOT)/syn/pnr/mct_cb_buffer/repair_buffers.tcl
