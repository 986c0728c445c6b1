# Decoder unit bench: make run BUILD=large|small CASES=group,name,...
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RTL := $(REPO)/rtl
BENCH := $(REPO)/dv/unit/decoder
MODEL := $(REPO)/dv/model
BUILD ?= large
CASES ?= all
OUT := $(REPO)/build/decoder/$(BUILD)
COMMA := ,

ifeq ($(BUILD),small)
  NUM_SISO := 4
  AXI_DATA_W := 128
else
  NUM_SISO := 16
  AXI_DATA_W := 256
endif

# Sizes the bench shares with the package
CB_ADDR_W := $(shell sed -n 's/.*CbAddrW = \([0-9]*\);.*/\1/p' $(RTL)/mct_pkg.sv)

# Packages first, then modules found by name in rtl/
PACKAGES := $(RTL)/mct_pkg.sv $(filter-out $(RTL)/mct_pkg.sv,$(wildcard $(RTL)/mct_*_pkg.sv))
CHECKERS := $(wildcard $(addprefix $(RTL)/sva/mct_,$(addsuffix _checker.sv, \
	cb_buffer decoder ext_mem perm_net qpp_agu bmu smu llr_ext tail_beta siso siso_array \
	bnd_store iter_ctrl)))
SOURCES := $(PACKAGES) $(BENCH)/mct_decoder_tb_top.sv $(BENCH)/mct_ext_mem_monitor.sv \
	$(BENCH)/mct_work_monitors.sv $(CHECKERS)
MODEL_SOURCES := $(addprefix $(MODEL)/,$(shell sed -n "s/^LIB_SOURCES := //p" $(MODEL)/Makefile))

VERILATOR_FLAGS := --cc --exe --build -j 2 --threads 1 --assert -Wno-fatal \
	-GNumSiso=$(NUM_SISO) -GAxiDataW=$(AXI_DATA_W) -y $(RTL) \
	-CFLAGS "-O2 -std=c++17 -I$(MODEL) -I$(BENCH) -DNUM_SISO=$(NUM_SISO) -DAXI_DATA_W=$(AXI_DATA_W) \
	-DCB_ADDR_W=$(CB_ADDR_W)"

.PHONY: all build run clean
all: run

build: $(OUT)/Vmct_decoder_tb_top

$(OUT)/Vmct_decoder_tb_top: $(SOURCES) $(wildcard $(RTL)/*.sv) $(BENCH)/decoder_bench.cpp \
		$(BENCH)/decoder_groups.h $(MODEL_SOURCES) $(MODEL)/mct_model.h
	mkdir -p $(OUT)
	verilator $(VERILATOR_FLAGS) --Mdir $(OUT) --top-module mct_decoder_tb_top \
		$(SOURCES) $(BENCH)/decoder_bench.cpp $(MODEL_SOURCES)

# Suite entries of one build run side by side, so the model is built under a lock
run:
	mkdir -p $(dir $(OUT))
	flock $(OUT).lock $(MAKE) --no-print-directory build
	$(OUT)/Vmct_decoder_tb_top +cases=$(CASES) | tee $(OUT)/run.$(subst $(COMMA),_,$(CASES)).log

clean:
	rm -rf $(OUT)
