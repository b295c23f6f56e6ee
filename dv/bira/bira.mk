# =============================================================================
# bira.mk : analyzer and repair unit testbench
# =============================================================================

BIRA_DIR    := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BIRA_RTL    := $(BIRA_DIR)/../../rtl
BIRA_BUILD  ?= $(if $(BUILD),$(BUILD)/bira_tb,$(BIRA_DIR)/../../build/bira_tb)
BIRA_MAPS   ?= 10000
BIRA_SEED   ?= 1
BIRA_JOBS   ?= 4
BIRA_OPT    ?= -O2
VERILATOR   ?= verilator

# Packages first, then the analyzer files and the repair unit
BIRA_RTL_SRC  = $(BIRA_RTL)/cm_repair_pkg.sv $(BIRA_RTL)/cm_mbist_pkg.sv \
                $(sort $(wildcard $(BIRA_RTL)/cm_mbist_bira*_pkg.sv)) \
                $(filter-out %_pkg.sv,$(sort $(wildcard $(BIRA_RTL)/cm_mbist_bira*.sv))) \
                $(BIRA_RTL)/cm_mbist_rep.sv
BIRA_TB_SRC  := $(BIRA_DIR)/cm_bira_tb.sv
# The project's reference analyzer classifies the misses
BIRA_CPP_SRC := $(BIRA_DIR)/cm_bira_main.cpp $(BIRA_DIR)/cm_bira_model.cpp \
                $(BIRA_DIR)/cm_bira_refmodel.cpp $(BIRA_DIR)/../model/cm_ref_model.cpp \
                $(BIRA_DIR)/../cpp/cm_mem_cfg.cpp $(BIRA_DIR)/../cpp/cm_macro_model.cpp
BIRA_CPP_HDR := $(BIRA_DIR)/cm_bira_model.h $(BIRA_DIR)/../model/cm_ref_model.h \
                $(BIRA_DIR)/../cpp/cm_mem_cfg.h

BIRA_BIN     := $(BIRA_BUILD)/Vcm_bira_tb
BIRA_CHECK   := $(BIRA_BUILD)/cm_bira_check

# Helpers such as cm_rf_1r1w are found by module name in rtl/. Lint warnings
# of the units belong to the lint target and do not stop this build.
BIRA_VFLAGS   = --cc --exe --build -j $(BIRA_JOBS) \
                --top-module cm_bira_tb --prefix Vcm_bira_tb \
                --assert --x-assign unique --x-initial unique -Wno-fatal \
                -I$(BIRA_RTL) -y $(BIRA_RTL) \
                -CFLAGS "-std=c++17 -I$(abspath $(BIRA_DIR)/../model) -I$(abspath $(BIRA_DIR)/../cpp)" \
                -MAKEFLAGS "OPT_FAST=$(BIRA_OPT) OPT_SLOW=-O1 OPT_GLOBAL=$(BIRA_OPT)"

BIRA_RUN_ARGS ?= +verilator+rand+reset+2 +verilator+seed+$(BIRA_SEED) \
                 --maps $(BIRA_MAPS) --seed $(BIRA_SEED)

# =============================================================================
# Builds
# =============================================================================
$(BIRA_BIN): $(BIRA_RTL_SRC) $(BIRA_TB_SRC) $(BIRA_CPP_SRC) $(BIRA_CPP_HDR) $(BIRA_RTL)/cm_assert.svh
	$(VERILATOR) $(BIRA_VFLAGS) --Mdir $(BIRA_BUILD) \
	  $(BIRA_RTL_SRC) $(BIRA_TB_SRC) $(abspath $(BIRA_CPP_SRC))

$(BIRA_CHECK): $(BIRA_DIR)/cm_bira_check.cpp $(BIRA_DIR)/cm_bira_model.cpp $(BIRA_CPP_HDR)
	mkdir -p $(BIRA_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -o $@ $(BIRA_DIR)/cm_bira_check.cpp $(BIRA_DIR)/cm_bira_model.cpp

# Directed tests, 10,000 random maps and the repair rate, in one run of make
# test
TEST_BINS += $(BIRA_BIN)
TEST_PLAN += $(call TEST_ONE,bira,$(BIRA_BIN) $(BIRA_RUN_ARGS))

# =============================================================================
# Targets
# =============================================================================
.PHONY: bira bira-build bira-build-bench bira-check

bira-build: $(BIRA_BIN) $(BIRA_CHECK)

# The bench alone, for the mutant runs
bira-build-bench: $(BIRA_BIN)

# Allocator self-check and generator mix, no RTL needed
bira-check: $(BIRA_CHECK)
	$(BIRA_CHECK) --stats 2000

# Directed tests, 10,000 random maps and the repair rate
bira: $(BIRA_BIN)
	$(BIRA_BIN) $(BIRA_RUN_ARGS)
