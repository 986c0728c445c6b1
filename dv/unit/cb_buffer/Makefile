# Code block buffer bench for both builds: make -C dv/unit/cb_buffer
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath ../../..)
OUT ?= $(ROOT)/build/cb_buffer
JOBS ?= 2

SOURCES := $(ROOT)/rtl/mct_pkg.sv $(ROOT)/rtl/mct_ram_1r1w.sv $(ROOT)/rtl/mct_cb_buffer.sv \
	$(ROOT)/rtl/sva/mct_cb_buffer_checker.sv
PKG := $(ROOT)/rtl/mct_pkg.sv
MACRO_MODELS := $(ROOT)/dv/gls/mct_macro_models.sv
SIZES := -DCB_ADDR_W=$(shell sed -n 's/.*CbAddrW = \([0-9]*\);.*/\1/p' $(PKG))
BENCHES := $(OUT)/s16/Vmct_cb_buffer $(OUT)/s4/Vmct_cb_buffer \
	$(OUT)/m16/Vmct_cb_buffer $(OUT)/m4/Vmct_cb_buffer

.PHONY: all run clean
all: run

$(OUT)/s%/Vmct_cb_buffer: $(SOURCES) tb_cb_buffer.cpp
	mkdir -p $(OUT)/s$*
	verilator --cc --exe --build -j $(JOBS) --threads 1 --assert -Wno-fatal -Wno-lint -Wno-style \
		--top-module mct_cb_buffer -GNumSiso=$* -CFLAGS "-O1 -std=c++17 -DLANES=$* $(SIZES)" \
		--Mdir $(OUT)/s$* $(SOURCES) tb_cb_buffer.cpp

# The same bench on the banks as synthesis tiles them, with the macro models of the netlist test
$(OUT)/m%/Vmct_cb_buffer: $(SOURCES) $(MACRO_MODELS) tb_cb_buffer.cpp
	mkdir -p $(OUT)/m$*
	verilator --cc --exe --build -j $(JOBS) --threads 1 --assert -Wno-fatal -Wno-lint -Wno-style \
		--top-module mct_cb_buffer -GNumSiso=$* -DSYNTHESIS \
		-CFLAGS "-O1 -std=c++17 -DLANES=$* -DTILED $(SIZES)" \
		--Mdir $(OUT)/m$* $(SOURCES) $(MACRO_MODELS) tb_cb_buffer.cpp

# Each model is compiled just before it runs, so a failure stops the suite before the next
# model is compiled. The mutant runner stops a suite at its first failure and saves that build.
run:
	@status=0; : > $(OUT)/run.log; \
	for bench in $(BENCHES); do \
	  $(MAKE) --no-print-directory -s $$bench || exit 1; \
	  $$bench | tee -a $(OUT)/run.log || status=1; done; \
	echo "$$(grep -c '^PASS ' $(OUT)/run.log) passed, $$(grep -c '^FAIL ' $(OUT)/run.log) failed"; \
	exit $$status

clean:
	rm -rf $(OUT)
