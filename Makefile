# Microcline-TDEC build, lint and test entry points

BUILD ?= large
BUILDS := large small
OUT := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= 2

# Verilator builds go through ccache when it is installed. Every model compiles the same
# runtime library, and every mutant copy the same bench and model sources, so only the
# mutated RTL is compiled again. Paths below the repository are hashed relative to it,
# so the copies under $(OUT)/mutants hit the same entries.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(OUT))/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif

RTL_SV := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' rtl/mct_common.f)
SVA_SV := $(wildcard rtl/sva/*.sv)

.PHONY: all lint lint-verilator lint-slang lint-format test test-unit test-top elab mutants mutants-long synth synth-smu synth-qpp pnr accuracy clean

all: lint test elab

lint: lint-format lint-verilator lint-slang

lint-format:
	@for f in $(RTL_SV) $(SVA_SV); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not Verible-formatted: $$f"; exit 1; }; \
	done

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "verilator lint, $$b build"; \
	  $(VERILATOR) --lint-only -Wall --top-module mct_top -f rtl/mct_$$b.f -f rtl/mct_sva.f || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang, $$b build"; \
	  $(SLANG) --top mct_top -f rtl/mct_$$b.f -f rtl/mct_sva.f -q || exit 1; \
	done

elab:
	@mkdir -p $(OUT)/elab
	@for b in $(BUILDS); do \
	  scripts/elab_check.sh $$b $(OUT)/elab || exit 1; \
	done

test:
	@rm -rf $(OUT)/logs
	@mkdir -p $(OUT)/logs
	scripts/run_suite.sh "top unit" $(OUT)/logs
	@scripts/summary.sh $(OUT)/logs

test-unit:
	@mkdir -p $(OUT)/logs
	scripts/run_suite.sh unit $(OUT)/logs

test-top:
	@mkdir -p $(OUT)/logs
	scripts/run_suite.sh top $(OUT)/logs

# CI runs the first draw of the table and the later rows that name a unit bench, the other
# later draws run in mutants-long
MUTANT_CI_LAST := M37
MUTANT_CI_ALSO := $(shell seq -f M%02g 72 111)

# CI leaves out the miters and eqy proofs of the listed survivors, which take up to half an hour each and
# cannot change the verdict of a listed row; make mutants-long runs them
mutants:
	MUTANT_LAST=$(MUTANT_CI_LAST) MUTANT_ALSO="$(MUTANT_CI_ALSO)" MUTANT_MITERS=0 scripts/run_mutants.py dv/mutants/mutants.tsv $(OUT)/mutants $(MUTANT_UNITS)

mutants-long:
	scripts/run_mutants.py dv/mutants/mutants.tsv $(OUT)/mutants $(MUTANT_UNITS)

# Gate-level run of one laid-out block through its unit bench (BLOCK=mct_siso of the large
# build, mct_qpp_agu or a unit of the DMA master, the context unit or iteration control of
# either build, as for make pnr, or the bench names siso and qpp). The QPP bench runs at the
# lane count of one decoder segment of the build unless QPP_LANES gives the netlist's own.
GLS_MODULE_siso := mct_siso
GLS_MODULE_qpp := mct_qpp_agu
GLS_MODULE_mct_siso := mct_siso
GLS_MODULE_mct_qpp_agu := mct_qpp_agu
GLS_BLOCKS := mct_dma_read mct_dma_write mct_desc_ctx_fetch mct_desc_ctx_check \
	mct_desc_ctx_setup mct_desc_ctx_jobs mct_desc_ctx_enc mct_desc_ctx_retire mct_regs_apb \
	mct_rr_job_seq mct_rr_fetch mct_rr_hout_write mct_rr_db_fill mct_rr_llr_align mct_rr_db_rows \
	mct_rr_walk_array mct_rr_deint_stream mct_iter_seq mct_iter_block mct_iter_post mct_iter_hd_plane \
	mct_bnd_store mct_bnd_store_gather mct_bnd_store_scatter mct_enc_setup mct_enc_input mct_enc_trellis \
	mct_enc_staging mct_enc_matrix mct_enc_select mct_enc_output
GLS_MODULE := $(or $(GLS_MODULE_$(BLOCK)),$(filter $(BLOCK),$(GLS_BLOCKS)))
GLS_NETLIST := build/pnr/$(BUILD)/$(GLS_MODULE)/results/asap7/$(GLS_MODULE)/base/6_final.v

.PHONY: gls
gls:
	@test -n "$(GLS_MODULE)" || { echo "set BLOCK to mct_siso, mct_qpp_agu or one of $(GLS_BLOCKS)"; exit 1; }
	GLS_BUILD=$(BUILD) QPP_LANES=$(QPP_LANES) scripts/gls.sh $(GLS_MODULE) \
		$(or $(NETLIST),$(GLS_NETLIST)) \
		$(OUT)/gls/$(BUILD)/$(GLS_MODULE)

# Top-level tests and the reset check on the synthesized netlist of make synth BUILD=small
GLS_TOP_TESTS ?= decode_harq encode

.PHONY: gls-top
gls-top:
	scripts/gls_top.sh $(or $(NETLIST),$(OUT)/synth_small/mct_top.v) $(OUT)/gls_top $(GLS_TOP_TESTS)

synth:
	syn/mct_top/run.sh $(BUILD) $(OUT)/synth_$(BUILD)

synth-smu:
	syn/mct_smu/run.sh $(OUT)/synth_smu

synth-qpp:
	syn/mct_qpp_agu/run.sh $(OUT)/synth_qpp

# Block layouts of one build, or of one block with BLOCK=<module>
pnr:
	syn/pnr/run.sh $(BUILD) $(BLOCK)

accuracy:
	$(MAKE) -C dv/model accuracy

clean:
	rm -rf $(OUT)

# Formal proofs, each harness also run with its assertions in Verilator
.PHONY: formal
formal:
	@TMPDIR=/tmp scripts/run_formal.py --out $(OUT)/formal --jobs $(JOBS)

# Line, branch and cover point coverage of one build over the top-level CI list. Each build
# has its own folder, so both can run side by side. The coverage model is compiled on every
# core, with the split files and -O1 of the testbench build.
COVERAGE_DIR := $(abspath $(OUT))/coverage/$(BUILD)
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_FLAGS := --coverage-line --coverage-user
.PHONY: coverage
coverage:
	nice $(MAKE) -C dv/tb build BUILD=$(BUILD) BUILD_DIR=$(COVERAGE_DIR)/sim \
	  VERILATOR_JOBS=$(COVERAGE_JOBS) EXTRA_VERILATOR_FLAGS="$(COVERAGE_FLAGS)"
	@rm -rf $(COVERAGE_DIR)/data
	@mkdir -p $(COVERAGE_DIR)/data
	-nice $(MAKE) -s -C dv/tb ci BUILD=$(BUILD) BUILD_DIR=$(COVERAGE_DIR)/sim \
	  VERILATOR_JOBS=$(COVERAGE_JOBS) EXTRA_VERILATOR_FLAGS="$(COVERAGE_FLAGS)" \
	  EXTRA_RUN_FLAGS=+coverage_dir=$(COVERAGE_DIR)/data > $(COVERAGE_DIR)/tests.log 2>&1
	scripts/coverage_report.py --build $(BUILD) --data $(COVERAGE_DIR)/data --out $(COVERAGE_DIR) \
	  --tests-log $(COVERAGE_DIR)/tests.log --exclusions dv/coverage/exclusions.txt \
	  --plan doc/verification.rst --tb-makefile dv/tb/Makefile
