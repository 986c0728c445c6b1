# Code block buffer, 6S banks in register file macros
export DESIGN_NAME = mct_cb_buffer

# The macros' write pins ask for 50 ps of hold and the ports drive them
# through little logic, so we repair hold with some margin
export HOLD_SLACK_MARGIN ?= 20

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = NumSiso $(MCT_NUM_SISO)

# The macros take most of the core and need channels between them
export CORE_UTILIZATION = 35
