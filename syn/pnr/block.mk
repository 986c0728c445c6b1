# Settings shared by every block layout, included at the end of each block's config.mk
export MCT_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../../..)

ifeq ($(filter $(BUILD),large small),)
  $(error set BUILD to large or small)
endif

# Build parameters, as mct_top receives them
mct_param = $(shell sed -n 's/^-G$(1)=//p' $(MCT_ROOT)/rtl/mct_$(BUILD).f)
MCT_NUM_SISO := $(call mct_param,NumSiso)
MCT_NUM_QUEUES := $(call mct_param,NumQueues)
MCT_AXI_DATA_W := $(call mct_param,AxiDataW)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

MCT_SOURCES := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(MCT_ROOT)/rtl/mct_common.f)
export VERILOG_FILES = $(addprefix $(MCT_ROOT)/,$(MCT_SOURCES)) \
  $(MCT_ROOT)/syn/macros/asap7_macros_blackbox.sv
export SDC_FILE = $(MCT_ROOT)/syn/pnr/$(DESIGN_NAME)/constraint.sdc

# Macros behind the RAM wrappers, the same list for every block
MCT_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MCT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MCT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export NUM_CORES ?= 4

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
