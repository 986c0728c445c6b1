# State metric engine alone, alpha direction, ASAP7 slow corner
MCT_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM = asap7
export DESIGN_NAME = mct_smu
export DESIGN_NICKNAME = mct_smu

export VERILOG_FILES = $(MCT_ROOT)/rtl/mct_pkg.sv $(MCT_ROOT)/rtl/mct_smu.sv
export SDC_FILE = $(MCT_ROOT)/syn/mct_smu/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNER = WC
