# QPP address unit alone, large build, ASAP7 slow corner
MCT_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM = asap7
export DESIGN_NAME = mct_qpp_agu
export DESIGN_NICKNAME = mct_qpp_agu

export VERILOG_FILES = $(MCT_ROOT)/rtl/mct_pkg.sv $(MCT_ROOT)/rtl/mct_qpp_agu.sv
export SDC_FILE = $(MCT_ROOT)/syn/mct_qpp_agu/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNER = WC
