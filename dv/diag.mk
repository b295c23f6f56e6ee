# =============================================================================
# diag.mk : diagnosis path checks and compression ratio measurement
# =============================================================================

# Extends the variables of dv.mk, so it is included after it
ifndef DV_TEST_BIN
$(error diag.mk needs the variables of dv.mk: include dv/dv.mk first)
endif

DIAG_BUILD   ?= $(abspath $(or $(BUILD),$(DV_DIR)/../build)/dv3)
DIAG_CPP_SRC := $(DV_DIR)/cpp/cm_stream.cpp \
                $(DV_DIR)/cpp/cm_dictionary.cpp \
                $(DV_DIR)/model/cm_diag_model.cpp
DIAG_DEP_SRC := $(DV_DIR)/model/cm_ref_model.cpp \
                $(DV_DIR)/cpp/cm_mem_cfg.cpp \
                $(DV_DIR)/cpp/cm_macro_model.cpp
DIAG_HDR      = $(wildcard $(DV_DIR)/cpp/*.h) $(wildcard $(DV_DIR)/model/*.h)

# =============================================================================
# Top-level tests
# =============================================================================
# tests_diag.cpp joins the testbench through the tests_* pattern of dv.mk and
# needs the decoder, the dictionary and the diagnosis model
DV_CPP_SRC += $(DIAG_CPP_SRC)
$(DV_TEST_BIN) $(DV_CHIP_BIN): $(DIAG_CPP_SRC)

# =============================================================================
# Self-check of the model, decoder and dictionary, C++ only
# =============================================================================
DIAG_CHECK := $(DIAG_BUILD)/cm_diag_check

$(DIAG_CHECK): $(DV_DIR)/cpp/cm_diag_check.cpp $(DIAG_CPP_SRC) $(DIAG_DEP_SRC) $(DIAG_HDR)
	mkdir -p $(DIAG_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Wextra $(DV_CPP_INC) -o $@ $(filter %.cpp,$^)

# =============================================================================
# Compression ratio on three 128 Kb memories
# =============================================================================
DIAG_RATIO_BIN := $(DIAG_BUILD)/ratio/Vcm_tb_ratio_top
DIAG_RATIO_SV  := $(DV_DIR)/tb/cm_tb_cfg_pkg.sv $(DV_DIR)/tb/cm_tb_macro.sv \
                  $(DV_DIR)/tb/cm_tb_chain.sv $(DV_DIR)/tb/cm_tb_ratio_top.sv \
                  $(DV_CHECK_SRC)
DIAG_RATIO_CPP := $(DV_DIR)/cpp/cm_ratio_main.cpp $(DIAG_CPP_SRC) $(DIAG_DEP_SRC)
DIAG_RATIO_ARGS ?= +verilator+rand+reset+2 +verilator+seed+$(DV_SEED)

$(DIAG_RATIO_BIN): $(DV_RTL_LIST) $(DV_RTL_SRC) $(DIAG_RATIO_SV) $(DIAG_RATIO_CPP) $(DIAG_HDR) \
                   $(DV_RTL_DIR)/cm_assert.svh
	@mkdir -p $(DIAG_BUILD)/ratio
	$(VERILATOR) --cc --exe --build -j $(DV_JOBS) \
	  --top-module cm_tb_ratio_top --prefix Vcm_tb_ratio_top \
	  --assert --x-assign unique --x-initial unique -I$(DV_RTL_DIR) \
	  -CFLAGS "-std=c++17 $(DV_CPP_INC)" $(DV_VL_OPT) \
	  --Mdir $(DIAG_BUILD)/ratio $(DV_RTL_SRC) $(DIAG_RATIO_SV) $(abspath $(DIAG_RATIO_CPP))

TEST_BINS += $(DIAG_CHECK) $(DIAG_RATIO_BIN)
TEST_PLAN += $(call TEST_ONE,ratio,$(DIAG_RATIO_BIN) $(DIAG_RATIO_ARGS)) \
             $(call TEST_ONE,diag_check,$(DIAG_CHECK))

# =============================================================================
# Targets
# =============================================================================
.PHONY: diag-check ratio

diag-check: $(DIAG_CHECK)
	$(DIAG_CHECK)

ratio: $(DIAG_RATIO_BIN)
	$(DIAG_RATIO_BIN) $(DIAG_RATIO_ARGS)

dv-build: $(DIAG_CHECK) $(DIAG_RATIO_BIN)
