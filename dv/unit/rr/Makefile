# Rate recovery unit testbench, both builds
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RTL := $(REPO)/rtl
BENCH := $(REPO)/dv/unit/rr
BUILD := $(REPO)/build/rr
MODEL := $(REPO)/dv/model

RR_RTL := $(addprefix $(RTL)/,mct_pkg.sv mct_rr_pkg.sv mct_ram_1r1w.sv mct_fifo.sv \
	mct_rr_req_gen.sv mct_rr_fetch.sv mct_rr_hout_write.sv mct_rr_job_seq.sv mct_rr_llr_align.sv \
	mct_rr_walk_array.sv mct_rr_walk_banks.sv mct_rr_walk.sv mct_rr_db_rows.sv mct_rr_deint_stream.sv \
	mct_rr_deint.sv mct_rr_db_fill.sv mct_rr_buffer.sv \
	mct_rate_recovery.sv \
	sva/mct_rate_recovery_checker.sv)

# The bench packs rr_job_t itself, so it takes the code block address width from the package
CB_ADDR_BITS := $(shell echo $$(( $$(sed -n 's/.*CbAddrW = \([0-9]*\);.*/\1/p' $(RTL)/mct_pkg.sv) + 1 )))

VERILATOR_FLAGS := --cc --exe --build -j 2 --threads 1 --assert -Wno-fatal \
	--x-initial unique --x-assign unique -CFLAGS "-O1 -std=c++17 -I$(BENCH) -I$(MODEL) -DCB_ADDR_BITS=$(CB_ADDR_BITS)"

LARGE := -GNumSiso=16 -GAxiDataW=256
SMALL := -GNumSiso=4 -GAxiDataW=128

.PHONY: all run lint clean
all: run

$(BUILD)/large/Vmct_rate_recovery: $(RR_RTL) $(BENCH)/tb_rr.cpp $(BENCH)/rr_reference.h $(MODEL)/mct_codec.cpp \
		$(MODEL)/mct_duobinary.cpp $(MODEL)/mct_model.h
	mkdir -p $(BUILD)/large
	verilator $(VERILATOR_FLAGS) $(LARGE) -CFLAGS "-DNUM_SISO=16 -DAXI_DATA_W=256" \
		--Mdir $(BUILD)/large --top-module mct_rate_recovery $(RR_RTL) $(BENCH)/tb_rr.cpp $(MODEL)/mct_codec.cpp \
		$(MODEL)/mct_duobinary.cpp

$(BUILD)/small/Vmct_rate_recovery: $(RR_RTL) $(BENCH)/tb_rr.cpp $(BENCH)/rr_reference.h $(MODEL)/mct_codec.cpp \
		$(MODEL)/mct_duobinary.cpp $(MODEL)/mct_model.h
	mkdir -p $(BUILD)/small
	verilator $(VERILATOR_FLAGS) $(SMALL) -CFLAGS "-DNUM_SISO=4 -DAXI_DATA_W=128" \
		--Mdir $(BUILD)/small --top-module mct_rate_recovery $(RR_RTL) $(BENCH)/tb_rr.cpp $(MODEL)/mct_codec.cpp \
		$(MODEL)/mct_duobinary.cpp

# Each model is compiled just before it runs, so a failure stops the suite before the next
# model is compiled. The mutant runner stops a suite at its first failure and saves that build.
run:
	$(MAKE) --no-print-directory -s $(BUILD)/large/Vmct_rate_recovery
	$(BUILD)/large/Vmct_rate_recovery +verilator+rand+reset+2 | sed 's/^\(PASS\|FAIL\) /\1 large_/' | tee $(BUILD)/large.log
	$(MAKE) --no-print-directory -s $(BUILD)/small/Vmct_rate_recovery
	$(BUILD)/small/Vmct_rate_recovery +verilator+rand+reset+2 | sed 's/^\(PASS\|FAIL\) /\1 small_/' | tee $(BUILD)/small.log
	@tail -q -n 1 $(BUILD)/large.log $(BUILD)/small.log | \
		awk '{ pass += $$1; fail += $$3 } END { printf "%d passed, %d failed\n", pass, fail; exit fail != 0 }'

lint:
	verilator --lint-only -Wall $(LARGE) --top-module mct_rate_recovery $(RR_RTL)
	verilator --lint-only -Wall $(SMALL) --top-module mct_rate_recovery $(RR_RTL)
	slang -q --top mct_rate_recovery $(RR_RTL)

clean:
	rm -rf $(BUILD)
