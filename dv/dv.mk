# =============================================================================
# dv.mk : Verilator builds and runs of the top-level testbench
# =============================================================================

DV_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DV_RTL_DIR  := $(DV_DIR)/../rtl
DV_BUILD    ?= $(abspath $(or $(BUILD),$(DV_DIR)/../build)/dv1)
DV_JOBS     ?= $(or $(JOBS),4)
DV_SEED     ?= 7
VERILATOR   ?= verilator

# C++ optimization of the models and harness. Model files that run only at
# start-up are built at -O1, which costs no run time.
DV_OPT      ?= -O2
DV_OPT_SLOW ?= -O1

# RTL file lists of the controller, collar and bus stage: packages first,
# then units, one per line, relative to rtl/; repeated files are kept once
DV_RTL_LIST := $(DV_RTL_DIR)/cm_mbist_top.f \
               $(DV_RTL_DIR)/cm_mbist_collar.f \
               $(DV_RTL_DIR)/cm_mbist_tbus_stage.f
DV_RTL_SRC   = $(addprefix $(DV_RTL_DIR)/,$(shell awk '!/^[[:space:]]*(\#|\/\/|\+)/ && NF && !seen[$$1]++ \
                 { print $$1 }' $(DV_RTL_LIST) 2>/dev/null))

# Checkers of the formal proofs, bound into every CAM and exporter
DV_CHECK_SRC := $(DV_DIR)/formal/cm_cam_props.sv \
                $(DV_DIR)/formal/cm_cam_bind.sv \
                $(DV_DIR)/formal/cm_exp_props.sv \
                $(DV_DIR)/formal/cm_exp_bind.sv

# Testbench write access to the diagnosis counters
DV_TB_VLT   := $(DV_DIR)/tb/cm_tb_backdoor.vlt

DV_TB_SRC   := $(DV_DIR)/tb/cm_tb_cfg_pkg.sv \
               $(DV_DIR)/tb/cm_tb_macro.sv \
               $(DV_DIR)/tb/cm_tb_chain.sv \
               $(DV_DIR)/tb/cm_tb_top.sv \
               $(DV_CHECK_SRC)

DV_CPP_SRC   = $(DV_DIR)/cpp/cm_main.cpp \
               $(DV_DIR)/cpp/cm_harness.cpp \
               $(DV_DIR)/cpp/cm_macro_model.cpp \
               $(DV_DIR)/cpp/cm_mem_cfg.cpp \
               $(sort $(wildcard $(DV_DIR)/cpp/tests_*.cpp)) \
               $(wildcard $(DV_DIR)/model/cm_ref_model.cpp) \
               $(DV_CPP_EXTRA)

DV_CPP_INC   = -I$(abspath $(DV_DIR)/cpp) -I$(abspath $(DV_DIR)/model)

# Flags of every Verilator build of the benches. The C++ level is set by
# OPT_FAST, OPT_SLOW and OPT_GLOBAL only, so that no -O in CFLAGS overrides
# them.
DV_VL_OPT    = -MAKEFLAGS "OPT_FAST=$(DV_OPT) OPT_SLOW=$(DV_OPT_SLOW) OPT_GLOBAL=$(DV_OPT)"

DV_VFLAGS    = --cc --exe --build -j $(DV_JOBS) \
               --top-module cm_tb_top --prefix Vcm_tb_top \
               --assert --x-assign unique --x-initial unique \
               -I$(DV_RTL_DIR) $(wildcard $(DV_RTL_DIR)/cm_lint_waivers.vlt) $(DV_TB_VLT) \
               -CFLAGS "-std=c++17 $(DV_CPP_INC)" $(DV_VL_OPT)

DV_RUN_ARGS ?= +verilator+rand+reset+2 +verilator+seed+$(DV_SEED)

DV_TB_DEPS   = $(DV_RTL_LIST) $(DV_RTL_SRC) $(DV_TB_SRC) $(DV_TB_VLT) $(DV_CPP_SRC) \
               $(wildcard $(DV_DIR)/cpp/*.h) $(wildcard $(DV_DIR)/model/*.h) $(DV_RTL_DIR)/cm_assert.svh

# =============================================================================
# Binaries, one per memory table
# =============================================================================
# make test runs the test table on the coverage build of coverage.mk; this
# plain build serves the mutants and single runs
DV_TEST_BIN := $(DV_BUILD)/test/Vcm_tb_top
DV_CHIP_BIN := $(DV_BUILD)/chip/Vcm_tb_top

$(DV_TEST_BIN): $(DV_TB_DEPS)
	@mkdir -p $(DV_BUILD)/test
	$(VERILATOR) $(DV_VFLAGS) -GTABLE_SEL=0 -CFLAGS -DCM_TABLE_SEL=0 \
	  --Mdir $(DV_BUILD)/test $(DV_RTL_SRC) $(DV_TB_SRC) $(abspath $(DV_CPP_SRC))

$(DV_CHIP_BIN): $(DV_TB_DEPS)
	@mkdir -p $(DV_BUILD)/chip
	$(VERILATOR) $(DV_VFLAGS) -GTABLE_SEL=1 -CFLAGS -DCM_TABLE_SEL=1 \
	  --Mdir $(DV_BUILD)/chip $(DV_RTL_SRC) $(DV_TB_SRC) $(abspath $(DV_CPP_SRC))

# Behavioural macro check, C++ only
DV_MACRO_CHECK := $(DV_BUILD)/cm_macro_check
$(DV_MACRO_CHECK): $(DV_DIR)/cpp/cm_macro_check.cpp $(DV_DIR)/cpp/cm_macro_model.cpp \
                   $(DV_DIR)/cpp/cm_mem_cfg.cpp $(wildcard $(DV_DIR)/cpp/*.h)
	mkdir -p $(DV_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -I$(DV_DIR)/cpp -o $@ $(filter %.cpp,$^)

# =============================================================================
# Sequencer unit testbench and reference model self-check
# =============================================================================
DV_SEQ_BUILD   ?= $(abspath $(or $(BUILD),$(DV_DIR)/../build)/dv2)
DV_SEQ_BIN     := $(DV_SEQ_BUILD)/seq/Vcm_seq_tb
DV_MODEL_CHECK := $(DV_SEQ_BUILD)/cm_ref_model_test
DV_CASES       := $(abspath $(DV_DIR)/tests/cases)

DV_SEQ_RTL_SRC  = $(DV_RTL_DIR)/cm_repair_pkg.sv $(DV_RTL_DIR)/cm_mbist_pkg.sv $(DV_RTL_DIR)/cm_mbist_chip_pkg.sv \
                  $(DV_RTL_DIR)/cm_clk_gate.sv $(DV_RTL_DIR)/cm_gated_reg.sv \
                  $(sort $(wildcard $(DV_RTL_DIR)/cm_mbist_seq*.sv))
DV_SEQ_CPP_SRC  = $(DV_DIR)/seq/cm_seq_bench.cpp $(DV_DIR)/model/cm_ref_model.cpp \
                  $(DV_DIR)/cpp/cm_mem_cfg.cpp $(DV_DIR)/cpp/cm_macro_model.cpp
DV_SEQ_DEPS     = $(DV_SEQ_RTL_SRC) $(DV_DIR)/seq/cm_seq_tb.sv $(DV_SEQ_CPP_SRC) \
                  $(wildcard $(DV_DIR)/model/*.h) $(wildcard $(DV_DIR)/cpp/cm_m*.h) \
                  $(DV_RTL_DIR)/cm_assert.svh
DV_SEQ_VFLAGS   = --cc --exe --build -j $(DV_JOBS) --top-module cm_seq_tb --prefix Vcm_seq_tb \
                  --assert --x-assign unique --x-initial unique -I$(DV_RTL_DIR) \
                  -CFLAGS "-std=c++17 $(DV_CPP_INC)" $(DV_VL_OPT)

$(DV_SEQ_BIN): $(DV_SEQ_DEPS)
	$(VERILATOR) $(DV_SEQ_VFLAGS) \
	  --Mdir $(DV_SEQ_BUILD)/seq $(DV_SEQ_RTL_SRC) $(DV_DIR)/seq/cm_seq_tb.sv \
	  $(abspath $(DV_SEQ_CPP_SRC))

$(DV_MODEL_CHECK): $(DV_DIR)/model/cm_ref_model_test.cpp $(DV_DIR)/model/cm_ref_model.cpp \
                   $(DV_DIR)/cpp/cm_mem_cfg.cpp $(DV_DIR)/cpp/cm_macro_model.cpp \
                   $(wildcard $(DV_DIR)/model/*.h) $(wildcard $(DV_DIR)/cpp/cm_m*.h)
	mkdir -p $(DV_SEQ_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Wextra $(DV_CPP_INC) -o $@ $(filter %.cpp,$^)

# =============================================================================
# Register header, compiled as C and as C++ and held to the register map
# =============================================================================
DV_HDR_CC    ?= gcc
DV_HDR_CXX   ?= g++
DV_HDR_CHECK := $(DV_DIR)/cpp/cm_regs_header_check.c
DV_HDR_DEPS  := $(DV_HDR_CHECK) $(DV_DIR)/../sw/cm_mbist_regs.h
DV_HDR_FLAGS := -Wall -Wextra -Werror -I$(DV_DIR)/../sw
DV_HDR_C     := $(DV_BUILD)/cm_regs_header_c
DV_HDR_CXX_BIN := $(DV_BUILD)/cm_regs_header_cxx

$(DV_HDR_C): $(DV_HDR_DEPS)
	@mkdir -p $(DV_BUILD)
	$(DV_HDR_CC) -std=c11 $(DV_HDR_FLAGS) -o $@ $(DV_HDR_CHECK)

$(DV_HDR_CXX_BIN): $(DV_HDR_DEPS)
	@mkdir -p $(DV_BUILD)
	$(DV_HDR_CXX) -x c++ -std=c++17 $(DV_HDR_FLAGS) -o $@ $(DV_HDR_CHECK)

# =============================================================================
# Parallel runs
# =============================================================================
# A plan lists runs, one a line: a name, a tab and a command that starts with
# the binary. TEST_EACH gives one run per test that the binary lists with
# --list, selected with +test=NAME or where the arguments hold {test}, and
# TEST_ONE gives a single run. {name} in a command stands for the run's name.
# $(call TEST_POOL,title,folder,plan) runs a plan on TEST_JOBS processes,
# leaves the logs in the folder and fails when any run failed.
#
# make test runs TEST_PLAN after building TEST_BINS. Another .mk file adds its
# runs with
#   TEST_BINS += $(FUSE_BINS)
#   TEST_PLAN += $(call TEST_EACH,fuse_chip,$(FUSE_BUILD)/chip/Vcm_fuse_tb_top,$(FUSE_RUN_ARGS))
# and may run a plan of its own with TEST_POOL.
TEST_RUNNER := $(DV_DIR)/run_tests.sh
TEST_OUT    ?= $(abspath $(or $(BUILD),$(DV_DIR)/../build)/runs)
TEST_JOBS   ?= $(DV_JOBS)

TEST_EACH    = printf '%s.*\t%s\n' '$(strip $(1))' '$(strip $(2) $(3))';
TEST_ONE     = printf '%s\t%s\n' '$(strip $(1))' '$(strip $(2))';
TEST_POOL    = mkdir -p $(2) && { $(3) } > $(2)/plan.txt && \
               $(TEST_RUNNER) -j $(TEST_JOBS) -t $(1) $(2) $(2)/plan.txt

TEST_BINS   += $(DV_CHIP_BIN) $(DV_MACRO_CHECK) $(DV_MODEL_CHECK) $(DV_HDR_C) $(DV_HDR_CXX_BIN)
TEST_PLAN   += $(call TEST_EACH,chip,$(DV_CHIP_BIN),$(DV_RUN_ARGS)) \
               $(call TEST_ONE,macro_check,$(DV_MACRO_CHECK)) \
               $(call TEST_ONE,model_check,$(DV_MODEL_CHECK) $(DV_CASES)) \
               $(call TEST_ONE,header_c,$(DV_HDR_C)) \
               $(call TEST_ONE,header_cxx,$(DV_HDR_CXX_BIN))

# =============================================================================
# Targets
# =============================================================================
.PHONY: dv-build dv-test-table dv-test-chip dv-macro-check dv-model-check dv-seq \
        dv-header-check dv-build-table dv-build-seq

dv-build: $(DV_TEST_BIN) $(DV_CHIP_BIN) $(DV_MACRO_CHECK) $(DV_SEQ_BIN) $(DV_MODEL_CHECK)

dv-macro-check: $(DV_MACRO_CHECK)
	$(DV_MACRO_CHECK)

dv-test-table: $(DV_TEST_BIN)
	$(DV_TEST_BIN) $(DV_RUN_ARGS) $(DV_TESTS)

dv-test-chip: $(DV_CHIP_BIN)
	$(DV_CHIP_BIN) $(DV_RUN_ARGS) $(DV_TESTS)

dv-model-check: $(DV_MODEL_CHECK)
	$(DV_MODEL_CHECK) $(DV_CASES)

dv-seq: $(DV_SEQ_BIN)
	$(DV_SEQ_BIN) $(DV_RUN_ARGS) +cases=$(DV_CASES) $(DV_SEQ_TESTS)

dv-header-check: $(DV_HDR_C) $(DV_HDR_CXX_BIN)
	$(DV_HDR_C)
	$(DV_HDR_CXX_BIN)

# Single binaries, for the mutant runs
dv-build-table: $(DV_TEST_BIN)

dv-build-seq: $(DV_SEQ_BIN)
