# Descriptor and context unit testbench, both builds
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RTL := $(REPO)/rtl
BENCH := $(REPO)/dv/unit/ctx
BUILD := $(REPO)/build/ctx
MODEL := $(REPO)/dv/model
MODEL_SOURCES := $(addprefix $(MODEL)/,mct_codec.cpp mct_duobinary.cpp mct_decoder_model.cpp mct_packing.cpp)

CTX_RTL := $(addprefix $(RTL)/,mct_pkg.sv mct_desc_ctx_pkg.sv mct_fifo.sv mct_desc_ctx_fetch.sv \
	mct_desc_ctx_check.sv mct_desc_ctx_setup.sv mct_desc_ctx_jobs.sv mct_desc_ctx_enc.sv \
	mct_desc_ctx_retire.sv mct_desc_ctx.sv sva/mct_desc_ctx_checker.sv)

VERILATOR_FLAGS := --cc --exe --build -j 2 --threads 1 --assert -Wno-fatal \
	--x-initial unique --x-assign unique -CFLAGS "-O1 -std=c++17 -I$(BENCH) -I$(MODEL)"

LARGE := -GNumSiso=16 -GNumQueues=8 -GAxiDataW=256
SMALL := -GNumSiso=4 -GNumQueues=4 -GAxiDataW=128
TB_SOURCES := $(BENCH)/tb_desc_ctx.cpp $(MODEL_SOURCES)
TB_DEPS := $(TB_SOURCES) $(BENCH)/ctx_reference.h $(MODEL)/mct_model.h

.PHONY: all run lint clean
all: run

$(BUILD)/large/Vmct_desc_ctx: $(CTX_RTL) $(TB_DEPS)
	mkdir -p $(BUILD)/large
	verilator $(VERILATOR_FLAGS) $(LARGE) \
		-CFLAGS "-DNUM_SISO=16 -DNUM_QUEUES=8 -DAXI_DATA_W=256" \
		--Mdir $(BUILD)/large --top-module mct_desc_ctx $(CTX_RTL) $(TB_SOURCES)

$(BUILD)/small/Vmct_desc_ctx: $(CTX_RTL) $(TB_DEPS)
	mkdir -p $(BUILD)/small
	verilator $(VERILATOR_FLAGS) $(SMALL) \
		-CFLAGS "-DNUM_SISO=4 -DNUM_QUEUES=4 -DAXI_DATA_W=128" \
		--Mdir $(BUILD)/small --top-module mct_desc_ctx $(CTX_RTL) $(TB_SOURCES)

# Each model is compiled just before it runs, so a failure stops the suite before the next
# model is compiled. The mutant runner stops a suite at its first failure and saves that build.
run:
	$(MAKE) --no-print-directory -s $(BUILD)/large/Vmct_desc_ctx
	$(BUILD)/large/Vmct_desc_ctx +verilator+rand+reset+2 | sed 's/^\(PASS\|FAIL\) /\1 large_/' | tee $(BUILD)/large.log
	$(MAKE) --no-print-directory -s $(BUILD)/small/Vmct_desc_ctx
	$(BUILD)/small/Vmct_desc_ctx +verilator+rand+reset+2 | sed 's/^\(PASS\|FAIL\) /\1 small_/' | tee $(BUILD)/small.log
	@tail -q -n 1 $(BUILD)/large.log $(BUILD)/small.log | \
		awk '{ pass += $$1; fail += $$3 } END { printf "%d passed, %d failed\n", pass, fail; exit fail != 0 }'

lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM $(LARGE) --top-module mct_desc_ctx $(CTX_RTL)
	verilator --lint-only -Wall -Wno-UNUSEDPARAM $(SMALL) --top-module mct_desc_ctx $(CTX_RTL)
	slang -q --top mct_desc_ctx $(CTX_RTL)

clean:
	rm -rf $(BUILD)
