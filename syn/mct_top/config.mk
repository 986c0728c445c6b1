# Whole subsystem, ASAP7 slow corner, build chosen by BUILD (large or small)
MCT_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

ifeq ($(filter $(BUILD),large small),)
  $(error set BUILD to large or small)
endif

export PLATFORM = asap7
export DESIGN_NAME = mct_top
export DESIGN_NICKNAME = mct_top_$(BUILD)

# Sources and top parameters come from the build's file list
MCT_SOURCES := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(MCT_ROOT)/rtl/mct_common.f)
export VERILOG_FILES = $(addprefix $(MCT_ROOT)/,$(MCT_SOURCES)) \
  $(MCT_ROOT)/syn/macros/asap7_macros_blackbox.sv
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Za-z0-9_]*\)=\(.*\)$$/\1 \2/p' \
  $(MCT_ROOT)/rtl/mct_$(BUILD).f)
export SDC_FILE = $(MCT_ROOT)/syn/mct_top/constraint.sdc

# Macros behind the RAM wrappers
MCT_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MCT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MCT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The hard-decision store is 2 x 6,144 bits of flops on purpose, because it is
# written one bit per engine per cycle
export SYNTH_MEMORY_MAX_BITS = 16384

# run.sh takes the flow's variables from here but runs the synthesis steps
# itself, one share of the distinct modules per Yosys process. Every module
# keeps its own hierarchy, and ABC maps with the area script because the
# speed script took over 20 minutes on rate recovery alone.
export SYNTH_HDL_FRONTEND = slang
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
