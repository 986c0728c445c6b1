# Hard-decision store and reader bench for both builds: make -C dv/unit/hd_store
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath ../../..)
OUT ?= $(ROOT)/build/hd_store
JOBS ?= 2

SOURCES := $(ROOT)/rtl/mct_pkg.sv $(ROOT)/rtl/mct_iter_pkg.sv $(ROOT)/rtl/mct_fifo.sv \
	$(ROOT)/rtl/mct_iter_hd_plane.sv $(ROOT)/rtl/mct_iter_hd_store.sv $(ROOT)/rtl/mct_iter_reader.sv \
	tb_hd_store.sv
BENCHES := $(OUT)/s16/Vtb_hd_store $(OUT)/s4/Vtb_hd_store

# Chunk words of the store, as in the microarchitecture's table of store sizes
WORDS_16 := 196
WORDS_4 := 192

.PHONY: all run clean
all: run

$(OUT)/s%/Vtb_hd_store: $(SOURCES) tb_hd_store.cpp
	mkdir -p $(OUT)/s$*
	verilator --cc --exe --build -j $(JOBS) --threads 1 --assert -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_hd_store -GNumSiso=$* \
		-CFLAGS "-O1 -std=c++17 -DLANES=$* -DHD_WORDS=$(WORDS_$*) -DHD_WORD_W=8" \
		--Mdir $(OUT)/s$* $(SOURCES) tb_hd_store.cpp

# Each model is compiled just before it runs, so a failure stops the suite before the next
# model is compiled
run:
	@status=0; : > $(OUT)/run.log; \
	for bench in $(BENCHES); do \
	  $(MAKE) --no-print-directory -s $$bench || exit 1; \
	  $$bench | tee -a $(OUT)/run.log || status=1; done; \
	echo "$$(grep -c '^PASS ' $(OUT)/run.log) passed, $$(grep -c '^FAIL ' $(OUT)/run.log) failed"; \
	exit $$status

clean:
	rm -rf $(OUT)
