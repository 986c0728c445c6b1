# Top-level Verilator testbench for mct_top
#   make -C dv/tb run BUILD=small TESTS="registers decode_k40"
#   make -C dv/tb ci BUILD=large
#   make -C dv/tb db BUILD=small
ROOT := $(abspath ../..)
BUILD ?= large
BUILD_DIR ?= $(ROOT)/build/tb/$(BUILD)
CASES := $(ROOT)/dv/tests/cases
MODEL := $(ROOT)/dv/model

ifeq ($(BUILD),large)
  BUILD_DEFINES := -DNUM_SISO=16 -DNUM_QUEUES=8 -DAXI_DATA_W=256
else ifeq ($(BUILD),small)
  BUILD_DEFINES := -DNUM_SISO=4 -DNUM_QUEUES=4 -DAXI_DATA_W=128
else
  $(error BUILD must be large or small)
endif

TB_SOURCES := tb_main.cpp tb_env.cpp tb_commands.cpp tb_duo_binary.cpp tb_encode.cpp tb_header.cpp tb_stress.cpp \
  axi_memory.cpp tb_coverage.cpp
MODEL_SOURCES := $(shell sed -n "s/^LIB_SOURCES := //p" $(MODEL)/Makefile)
SVA_LIST := $(if $(wildcard $(ROOT)/rtl/mct_sva.f),-f rtl/mct_sva.f)

# The design, with its bound checkers. A gate-level build passes a netlist and its cell
# and macro models here instead.
DUT_SOURCES ?= -y rtl -f rtl/mct_$(BUILD).f $(SVA_LIST)

# Parallel C++ compile jobs of the Verilator build
VERILATOR_JOBS ?= 2

# The generated code is split into files of about 20,000 statements and functions of about
# 2,000, and compiled with -O1. Unsplit at -O2, a few very large functions took most of the
# compile time of the large build.
VERILATOR_FLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --top-module mct_top --threads 1 \
  --assert --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
  --output-split 20000 --output-split-cfuncs 2000 \
  -CFLAGS "-O1 -std=c++17 -I$(CURDIR) -I$(MODEL) -I$(ROOT)/sw/include $(BUILD_DEFINES) -DBUILD_NAME='\"$(BUILD)\"'"
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

# Extra options, used by the coverage build
EXTRA_VERILATOR_FLAGS ?=
EXTRA_RUN_FLAGS ?=

# CI list, about 6 minutes of simulation on one core in the large build and 2.4 in the small one (make ci);
# the long list runs outside CI
CI_TESTS := registers regs_header reg_tables reg_doorbell reg_ring_move reg_fence \
  decode_k40 decode_sizes decode_rv decode_filler decode_algo decode_stop decode_harq \
  decode_modes decode_lanes fence_running reg_cq_head_behind cpl_write_decerr \
  validation validation_qpp queues flush flush_paused dma_errors dma_error_record fetch_error cpl_write_error \
  reset_traffic fence_decode axi_interleave irq throughput reconfig encode \
  abort_stages abort_harq_partial abort_retiring queue_retire flush_one_slot flush_writes ring_move_busy ring_move_flush \
  decode_harq_m128 qstat qstat_clear_race memory_lifetime stress_1 stress_2 stress_3 \
  encode_dma encode_loopback encode_mixed encode_abort encode_abort_stages encode_abort_output \
  encode_cycles encode_tables \
  reg_strobes reg_unmapped reg_pprot reset_registers ring_sizes ring_clear_split address_high \
  validation_order rate_k0_wrap irq_coalesce irq_coalesce_wide irq_after_b cpl_error_queues \
  qstat_snapshot queue_status queue_weights queue_retire_kinds pause_frozen perf_counters flush_cmd \
  harq_chain_queues abort_harq_wait queue_order_kinds abort_paused reg_map_sweep decode_large_e_start \
  address_top filler_edges \
  db_decode_sizes db_decode_rates db_decode_stop db_validation db_validation_order db_reconfig \
  db_abort db_flush db_fence db_encode db_encode_every_n db_encode_loopback db_qstat db_dma_errors \
  db_throughput_864 db_throughput_2400 \
  pack_decisions pack_fence_rank pack_throughput pack_skip pack_reconfig pack_fence_keep pack_fence_commit pack_fence_sweep \
  flush_all_resume pack_mixed pack_mixed_2 pack_mixed_3 pack_mixed_4 pack_mixed_5 pack_mixed_6
LONG_TESTS := decode_sizes_long validation_qpp_long queues_long throughput_long reconfig_long \
  stress_long_4 stress_long_5 stress_long_6 stress_long_7 encode_sizes_long \
  encode_large_e encode_mixed_fast ring_sizes_long decode_large_e pack_mixed_long
# The duo-binary tests of the CI list, which make db runs alone
DB_TESTS := db_decode_sizes db_decode_rates db_decode_stop db_validation db_validation_order db_reconfig \
  db_abort db_flush db_fence db_encode db_encode_every_n db_encode_loopback db_qstat db_dma_errors \
  db_throughput_864 db_throughput_2400
TESTS ?= $(CI_TESTS)

SIM := $(BUILD_DIR)/Vmct_top

.PHONY: build run ci long db clean

build: $(SIM)

$(SIM): Makefile $(TB_SOURCES) $(wildcard *.h) $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/sva/*.sv $(ROOT)/rtl/*.f) \
    $(wildcard $(MODEL)/*.cpp) $(MODEL)/mct_model.h $(ROOT)/sw/include/mct_regs.h
	@mkdir -p $(BUILD_DIR)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) $(EXTRA_VERILATOR_FLAGS) --Mdir $(BUILD_DIR) -o Vmct_top \
	  $(DUT_SOURCES) \
	  $(addprefix $(CURDIR)/,$(TB_SOURCES)) $(addprefix $(MODEL)/,$(MODEL_SOURCES))

run: $(SIM)
	cd $(ROOT) && $(SIM) $(RUN_FLAGS) $(EXTRA_RUN_FLAGS) --cases $(CASES) $(TESTS)

ci: TESTS = $(CI_TESTS)
ci: run

long: TESTS = $(LONG_TESTS)
long: run

db: TESTS = $(DB_TESTS)
db: run

clean:
	rm -rf $(BUILD_DIR)
