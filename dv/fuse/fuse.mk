# =============================================================================
# fuse.mk : Verilator builds and runs of the fuse controller testbench
# =============================================================================

FUSE_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FUSE_RTL_DIR := $(FUSE_DIR)/../../rtl
FUSE_SW_DIR  := $(FUSE_DIR)/../../sw
FUSE_BUILD   ?= $(abspath $(or $(BUILD),$(FUSE_DIR)/../../build)/fuse)
FUSE_JOBS    ?= $(or $(DV_JOBS),$(JOBS),2)
FUSE_SEED    ?= 7
VERILATOR    ?= verilator

# Tests to run, all of every build when empty; a name that no build holds
# fails the run
FUSE_TESTS   ?=

FUSE_RTL_SRC  = $(addprefix $(FUSE_RTL_DIR)/,$(shell awk '!/^[[:space:]]*(\#|\/\/|\+)/ && NF && !seen[$$1]++ \
                  { print $$1 }' $(FUSE_RTL_DIR)/cm_fuse_top.f 2>/dev/null))
FUSE_TB_SRC  := $(FUSE_DIR)/tb/cm_fuse_tb_top.sv
# Checkers of the formal proofs, bound into the macro sequencer and the top
FUSE_TB_SRC  += $(addprefix $(FUSE_DIR)/../formal/,cm_fuse_mac_props.sv cm_fuse_mac_bind.sv \
                  cm_fuse_top_props.sv cm_fuse_top_bind.sv)

FUSE_MODEL_SRC = $(wildcard $(FUSE_DIR)/model/cm_fuse_model.cpp) \
                 $(wildcard $(FUSE_DIR)/cpp/cm_fuse_macro.cpp)
FUSE_CPP_SRC   = $(FUSE_DIR)/cpp/cm_fuse_main.cpp \
                 $(FUSE_DIR)/cpp/cm_fuse_harness.cpp \
                 $(sort $(wildcard $(FUSE_DIR)/cpp/tests_fuse_*.cpp)) \
                 $(FUSE_MODEL_SRC)
FUSE_CPP_DEPS  = $(FUSE_CPP_SRC) $(wildcard $(FUSE_DIR)/cpp/*.h) $(wildcard $(FUSE_DIR)/model/*.h) \
                 $(FUSE_DIR)/../cpp/cm_runner.h
FUSE_CPP_INC   = -I$(abspath $(FUSE_DIR)/cpp) -I$(abspath $(FUSE_DIR)/model) \
                 -I$(abspath $(FUSE_SW_DIR)) -I$(abspath $(FUSE_DIR)/../cpp)

FUSE_VFLAGS    = --cc --exe --build -j $(FUSE_JOBS) \
                 --top-module cm_fuse_tb_top --prefix Vcm_fuse_tb_top \
                 --assert --x-assign unique --x-initial unique \
                 -I$(FUSE_RTL_DIR) $(wildcard $(FUSE_RTL_DIR)/cm_lint_waivers.vlt) \
                 -CFLAGS "-O2 -std=c++17 $(FUSE_CPP_INC)" \
                 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

FUSE_RUN_ARGS ?= +verilator+rand+reset+2 +verilator+seed+$(FUSE_SEED)

# =============================================================================
# Binaries
# =============================================================================
# chip   chip table, chip timing: load time and production flows
# fast   chip table, short pulse, setup and hold
# table  test table with absent memories and extreme widths, short timing
# small  chip table, short timing, an array of 256 fuses
FUSE_FAST_TIMING := -GT_PULSE_RESET=8 -GT_SETUP_RESET=4 -GT_HOLD_RESET=4

FUSE_BUILDS   := chip fast table small
FUSE_PARAMS_chip  := -GTABLE_SEL=0
FUSE_PARAMS_fast  := -GTABLE_SEL=0 $(FUSE_FAST_TIMING)
FUSE_PARAMS_table := -GTABLE_SEL=1 $(FUSE_FAST_TIMING)
FUSE_PARAMS_small := -GTABLE_SEL=0 -GARRAY_BITS=256 $(FUSE_FAST_TIMING)
FUSE_DEFS_chip    := -DCM_FUSE_BUILD=0
FUSE_DEFS_fast    := -DCM_FUSE_BUILD=1
FUSE_DEFS_table   := -DCM_FUSE_BUILD=2
FUSE_DEFS_small   := -DCM_FUSE_BUILD=3

FUSE_BIN = $(FUSE_BUILD)/$(1)/Vcm_fuse_tb_top
FUSE_BINS := $(foreach b,$(FUSE_BUILDS),$(call FUSE_BIN,$(b)))
FUSE_TB_DEPS = $(FUSE_RTL_DIR)/cm_fuse_top.f $(FUSE_RTL_SRC) $(FUSE_TB_SRC) $(FUSE_CPP_DEPS) \
               $(FUSE_RTL_DIR)/cm_assert.svh

define FUSE_BUILD_RULE
$(call FUSE_BIN,$(1)): $(FUSE_TB_DEPS)
	@mkdir -p $(FUSE_BUILD)/$(1)
	$(VERILATOR) $(FUSE_VFLAGS) $(FUSE_PARAMS_$(1)) -CFLAGS $(FUSE_DEFS_$(1)) \
	  --Mdir $(FUSE_BUILD)/$(1) $(FUSE_RTL_SRC) $(FUSE_TB_SRC) $(abspath $(FUSE_CPP_SRC))
endef
$(foreach b,$(FUSE_BUILDS),$(eval $(call FUSE_BUILD_RULE,$(b))))

# =============================================================================
# Reference and macro model self-check, C++ only
# =============================================================================
FUSE_MODEL_TEST  = $(wildcard $(FUSE_DIR)/model/cm_fuse_model_check.cpp)
FUSE_MODEL_CHECK := $(FUSE_BUILD)/cm_fuse_model_check
FUSE_MODEL_ARGS  := --chip-pkg $(FUSE_RTL_DIR)/cm_fuse_chip_pkg.sv

$(FUSE_MODEL_CHECK): $(FUSE_MODEL_TEST) $(FUSE_MODEL_SRC) $(wildcard $(FUSE_DIR)/model/*.h) \
                     $(wildcard $(FUSE_DIR)/cpp/cm_fuse_macro*.h)
	@test -n "$(FUSE_MODEL_TEST)" || { echo "FAIL fuse-model-check: no model self-check source"; exit 1; }
	@mkdir -p $(FUSE_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Wextra $(FUSE_CPP_INC) -o $@ $(filter %.cpp,$^)

# =============================================================================
# Register header, compiled as C and as C++ and held to the register map
# =============================================================================
FUSE_HDR_CC    ?= gcc
FUSE_HDR_CXX   ?= g++
FUSE_HDR_CHECK := $(FUSE_DIR)/cpp/cm_fuse_regs_header_check.c
FUSE_HDR_FLAGS := -Wall -Wextra -Werror -I$(FUSE_SW_DIR)

# =============================================================================
# Targets
# =============================================================================
.PHONY: fuse-build fuse-test fuse-model-check fuse-header-check fuse-list \
        $(addprefix fuse-test-,$(FUSE_BUILDS))

# make test runs the model self-check in the pool of dv.mk, and the tests on
# the instrumented twins of coverage.mk
TEST_BINS += $(FUSE_MODEL_CHECK)
TEST_PLAN += $(call TEST_ONE,fuse_model_check,$(FUSE_MODEL_CHECK) $(FUSE_MODEL_ARGS))

fuse-build: $(FUSE_BINS) $(FUSE_MODEL_CHECK)

fuse-model-check: $(FUSE_MODEL_CHECK)
	$(FUSE_MODEL_CHECK) $(FUSE_MODEL_ARGS)

fuse-header-check: $(FUSE_HDR_CHECK) $(FUSE_SW_DIR)/cm_fuse_regs.h
	@mkdir -p $(FUSE_BUILD)
	$(FUSE_HDR_CC) -std=c11 $(FUSE_HDR_FLAGS) -o $(FUSE_BUILD)/cm_fuse_regs_header_c $(FUSE_HDR_CHECK)
	$(FUSE_HDR_CXX) -x c++ -std=c++17 $(FUSE_HDR_FLAGS) -o $(FUSE_BUILD)/cm_fuse_regs_header_cxx \
	  $(FUSE_HDR_CHECK)
	$(FUSE_BUILD)/cm_fuse_regs_header_c
	$(FUSE_BUILD)/cm_fuse_regs_header_cxx

fuse-list: $(FUSE_BINS)
	@for b in $(FUSE_BUILDS); do \
	  $(FUSE_BUILD)/$$b/Vcm_fuse_tb_top --list | sed "s/^/$$b /"; \
	done

# Every build runs the chosen tests that it holds, or all of its tests; the
# target fails at the end when any run failed or a chosen test is held by no
# build
FUSE_RUN_BUILD = \
  bin=$(call FUSE_BIN,$(1)); \
  if [ -z "$(strip $(FUSE_TESTS))" ]; then \
    $$bin $(FUSE_RUN_ARGS) || status=1; \
  else \
    sel=""; \
    for t in $(FUSE_TESTS); do $$bin --list | grep -qx "$$t" && sel="$$sel $$t"; done; \
    if [ -n "$$sel" ]; then $$bin $(FUSE_RUN_ARGS) $$sel || status=1; fi; \
  fi;

$(addprefix fuse-test-,$(FUSE_BUILDS)): fuse-test-%: $(FUSE_BUILD)/%/Vcm_fuse_tb_top
	@status=0; $(call FUSE_RUN_BUILD,$*) exit $$status

fuse-test: $(FUSE_BINS) $(FUSE_MODEL_CHECK)
	@status=0; \
	for t in $(FUSE_TESTS); do \
	  found=0; \
	  for b in $(FUSE_BINS); do $$b --list | grep -qx "$$t" && found=1; done; \
	  if [ $$found = 0 ]; then echo "FAIL $$t: no such test in any fuse build"; status=1; fi; \
	done; \
	$(FUSE_MODEL_CHECK) $(FUSE_MODEL_ARGS) || status=1; \
	$(foreach b,$(FUSE_BUILDS),$(call FUSE_RUN_BUILD,$(b))) \
	exit $$status
