# AXI DMA master testbench, both bus widths
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RTL := $(REPO)/rtl
BENCH := $(REPO)/dv/unit/dma
BUILD := $(REPO)/build/dma

DMA_RTL := $(addprefix $(RTL)/,mct_pkg.sv mct_ram_1r1w.sv mct_fifo.sv mct_dma_slice.sv \
	mct_dma_rr_arb.sv mct_dma_splitter.sv mct_dma_rd_buffer.sv mct_dma_read.sv \
	mct_dma_write.sv mct_axi_dma.sv)
DMA_SVA := $(wildcard $(RTL)/sva/mct_axi_dma_checker.sv)

VERILATOR_FLAGS := --cc --exe --build -j 2 --threads 1 --assert -Wno-fatal \
	--top-module mct_axi_dma -CFLAGS "-O1 -std=c++17"

WIDTHS := 256 128

.PHONY: all run lint clean
all: run

$(BUILD)/%/Vmct_axi_dma: $(DMA_RTL) $(DMA_SVA) $(BENCH)/tb_dma.cpp
	mkdir -p $(BUILD)/$*
	verilator $(VERILATOR_FLAGS) -GAxiDataW=$* -CFLAGS -DAXI_DATA_W=$* --Mdir $(BUILD)/$* \
		$(DMA_RTL) $(DMA_SVA) $(BENCH)/tb_dma.cpp > $(BUILD)/$*.build.log

# Each model is compiled just before it runs, so a failure stops the suite before the next
# model is compiled. The mutant runner stops a suite at its first failure and saves that build.
run:
	@rm -f $(BUILD)/results.log
	@for w in $(WIDTHS); do \
	  $(MAKE) --no-print-directory -s $(BUILD)/$$w/Vmct_axi_dma || exit 1; \
	  $(BUILD)/$$w/Vmct_axi_dma | tee -a $(BUILD)/results.log; done
	@grep -E '^[0-9]+ passed' $(BUILD)/results.log | \
		awk '{ pass += $$1; fail += $$3 } END { printf "%d passed, %d failed\n", pass, fail; exit fail != 0 }'

lint:
	for w in $(WIDTHS); do \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM -GAxiDataW=$$w --top-module mct_axi_dma \
	    $(DMA_RTL) $(DMA_SVA) || exit 1; \
	  slang -q --top mct_axi_dma -GAxiDataW=$$w $(DMA_RTL) $(DMA_SVA) || exit 1; \
	done

clean:
	rm -rf $(BUILD)
