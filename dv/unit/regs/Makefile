# Register file and queue manager testbench, large and small builds
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RTL := $(REPO)/rtl
BENCH := $(REPO)/dv/unit/regs
BUILD := $(REPO)/build/regs

REGS_RTL := $(addprefix $(RTL)/,mct_pkg.sv mct_fifo.sv mct_regs_wrr.sv mct_regs_cpl.sv \
	mct_regs_irq.sv mct_regs_perf.sv mct_regs_flush.sv mct_regs_ring.sv mct_regs_stats.sv mct_regs_tables.sv mct_regs_apb.sv mct_regs_queues.sv sva/mct_regs_queues_checker.sv \
	sva/mct_regs_stats_checker.sv)
STATS_RTL := $(addprefix $(RTL)/,mct_pkg.sv mct_regs_stats.sv sva/mct_regs_stats_checker.sv)

VERILATOR_FLAGS := --cc --exe --build -j 2 --threads 1 --assert -Wno-fatal \
	--top-module mct_regs_queues -CFLAGS "-O1 -std=c++17"

# siso, queues, bus bits
BUILDS := large small
large := 16 8 256
small := 4 4 128
export large small

.PHONY: all run lint clean
all: run

$(BUILD)/%/Vmct_regs_queues: $(REGS_RTL) $(BENCH)/tb_regs.cpp
	mkdir -p $(BUILD)/$*
	set -- $($*); verilator $(VERILATOR_FLAGS) -GNumSiso=$$1 -GNumQueues=$$2 -GAxiDataW=$$3 \
		-CFLAGS "-DNUM_SISO=$$1 -DNUM_QUEUES=$$2 -DAXI_DATA_W=$$3" --Mdir $(BUILD)/$* \
		$(REGS_RTL) $(BENCH)/tb_regs.cpp > $(BUILD)/$*.build.log

$(BUILD)/%/Vmct_regs_stats: $(STATS_RTL) $(BENCH)/tb_stats.cpp
	mkdir -p $(BUILD)/$*/stats
	set -- $($*); verilator $(VERILATOR_FLAGS:mct_regs_queues=mct_regs_stats) -GNumQueues=$$2 \
		-CFLAGS "-DNUM_QUEUES=$$2" --Mdir $(BUILD)/$*/stats -o ../Vmct_regs_stats \
		$(STATS_RTL) $(BENCH)/tb_stats.cpp > $(BUILD)/$*.stats.build.log

# Each model is compiled just before it runs, so a failure stops the suite before the next
# model is compiled. The mutant runner stops a suite at its first failure and saves that build.
run:
	@rm -f $(BUILD)/results.log
	@status=0; \
	for b in $(BUILDS); do \
	  $(MAKE) --no-print-directory -s $(BUILD)/$$b/Vmct_regs_queues || exit 1; \
	  $(BUILD)/$$b/Vmct_regs_queues | tee -a $(BUILD)/results.log || status=1; \
	  $(MAKE) --no-print-directory -s $(BUILD)/$$b/Vmct_regs_stats || exit 1; \
	  $(BUILD)/$$b/Vmct_regs_stats | tee -a $(BUILD)/results.log || status=1; \
	done; \
	grep -E '^[0-9]+ passed' $(BUILD)/results.log | \
	  awk '{ pass += $$1; fail += $$3 } END { printf "%d passed, %d failed\n", pass, fail; exit fail != 0 }' || status=1; \
	if [ $$status -ne 0 ] && ! grep -q '^FAIL' $(BUILD)/results.log; then \
	  echo "FAIL regs: a simulation stopped before its summary"; \
	fi; \
	exit $$status

lint:
	for b in $(BUILDS); do \
	  set -- $${!b}; \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM -GNumSiso=$$1 -GNumQueues=$$2 -GAxiDataW=$$3 \
	    --top-module mct_regs_queues $(REGS_RTL) || exit 1; \
	  slang -q --top mct_regs_queues -GNumSiso=$$1 -GNumQueues=$$2 -GAxiDataW=$$3 $(REGS_RTL) || exit 1; \
	done

clean:
	rm -rf $(BUILD)
