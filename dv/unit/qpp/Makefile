# QPP address unit and network bench for both builds, and the RAM wrapper bench
# Run everything with: make -C dv/unit/qpp
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath ../../..)
OUT ?= $(ROOT)/build/qpp
JOBS ?= 2

SOURCES := $(ROOT)/rtl/mct_pkg.sv $(ROOT)/rtl/mct_qpp_agu.sv $(ROOT)/rtl/mct_perm_net.sv \
	$(ROOT)/rtl/sva/mct_qpp_agu_checker.sv $(ROOT)/rtl/sva/mct_perm_net_checker.sv tb_qpp.sv
RAM_SOURCES := $(ROOT)/dv/gls/mct_macro_models.sv $(ROOT)/rtl/mct_ram_1r1w.sv $(ROOT)/rtl/mct_ram_1p.sv \
	ram/tb_ram.sv
VFLAGS := -j $(JOBS) --threads 1 --assert -Wno-fatal -Wno-lint -Wno-style
BENCHES := $(OUT)/s16/Vtb_qpp $(OUT)/s4/Vtb_qpp $(OUT)/ram/Vtb_ram

.PHONY: all run clean gls
all: run

$(OUT)/s%/Vtb_qpp: $(SOURCES) tb_qpp.cpp
	mkdir -p $(OUT)/s$*
	verilator --cc --exe --build $(VFLAGS) --top-module tb_qpp -CFLAGS "-O1 -std=c++17" \
		-GLanes=$* -CFLAGS -DLANES=$* --Mdir $(OUT)/s$* $(SOURCES) tb_qpp.cpp

# The macro models stand in for the platform RAMs, so the tiled mapping runs too
$(OUT)/ram/Vtb_ram: $(RAM_SOURCES)
	mkdir -p $(OUT)/ram
	verilator --binary --timing $(VFLAGS) -DSYNTHESIS --top-module tb_ram --Mdir $(OUT)/ram \
		$(RAM_SOURCES)

# Each model is compiled just before it runs, so a failure stops the suite before the next
# model is compiled. The mutant runner stops a suite at its first failure and saves that build.
run:
	@status=0; : > $(OUT)/run.log; \
	for bench in $(BENCHES); do \
	  $(MAKE) --no-print-directory -s $$bench || exit 1; \
	  $$bench | tee -a $(OUT)/run.log || status=1; done; \
	echo "$$(grep -c '^PASS ' $(OUT)/run.log) passed, $$(grep -c '^FAIL ' $(OUT)/run.log) failed"; \
	exit $$status

# Gate-level variant of the bench at the netlist's lane count (GLS_LANES). The netlist
# replaces the address unit and its bound checker, and the networks stay RTL. The netlist is
# of the decoder configuration, so the encoder-mode cases are left out.
GLS_OUT ?= $(OUT)/gls
GLS_LANES ?= 16
GLS_SOURCES := $(filter-out %/mct_qpp_agu.sv %/mct_qpp_agu_checker.sv,$(SOURCES))

gls:
	@test -f "$(NETLIST)" || { echo "no netlist '$(NETLIST)', set NETLIST"; exit 1; }
	mkdir -p $(GLS_OUT)
	verilator --cc --exe --build $(VFLAGS) --top-module tb_qpp -CFLAGS "-O1 -std=c++17" \
		-Wno-PINNOTFOUND -GLanes=$(GLS_LANES) -CFLAGS -DLANES=$(GLS_LANES) \
		-GArpEncoder=0 -CFLAGS -DARP_ENCODER=0 \
		--Mdir $(GLS_OUT) $(NETLIST) $(GLS_SOURCES) tb_qpp.cpp
	$(GLS_OUT)/Vtb_qpp | tee $(GLS_OUT)/run.log

clean:
	rm -rf $(OUT)
