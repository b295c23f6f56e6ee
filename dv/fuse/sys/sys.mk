# =============================================================================
# sys.mk : Verilator build and runs of the MBIST and fuse system bench
# =============================================================================

SYS_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
SYS_ROOT     := $(or $(patsubst %/dv/fuse/sys,%,$(filter %/dv/fuse/sys,$(SYS_DIR))),.)
SYS_RTL_DIR  := $(SYS_ROOT)/rtl
SYS_DV_DIR   := $(SYS_ROOT)/dv
SYS_BUILD    ?= $(abspath $(or $(BUILD),$(SYS_ROOT)/build)/sys)
SYS_JOBS     ?= $(or $(DV_JOBS),$(JOBS),2)
VERILATOR    ?= verilator

# Fixed seeds; every test runs once per seed
SYS_SEEDS    ?= 7
# Tests to run, all when empty
SYS_TESTS    ?=

# RTL of the MBIST controller, collar, bus stage and fuse controller:
# packages first, then units, repeated files kept once
SYS_RTL_LIST := $(SYS_RTL_DIR)/cm_mbist_top.f \
                $(SYS_RTL_DIR)/cm_mbist_collar.f \
                $(SYS_RTL_DIR)/cm_mbist_tbus_stage.f \
                $(SYS_RTL_DIR)/cm_fuse_top.f
SYS_RTL_SRC   = $(addprefix $(SYS_RTL_DIR)/,$(shell awk '!/^[[:space:]]*(\#|\/\/|\+)/ && NF && !seen[$$1]++ \
                  { print $$1 }' $(SYS_RTL_LIST) 2>/dev/null))

# The MBIST bench's collar chain and macro shells, and its checkers of the
# formal proofs bound into the CAM, exporter and fuse controller
SYS_TB_SRC   := $(SYS_DV_DIR)/tb/cm_tb_cfg_pkg.sv \
                $(SYS_DV_DIR)/tb/cm_tb_macro.sv \
                $(SYS_DV_DIR)/tb/cm_tb_chain.sv \
                $(SYS_DV_DIR)/formal/cm_cam_props.sv \
                $(SYS_DV_DIR)/formal/cm_cam_bind.sv \
                $(SYS_DV_DIR)/formal/cm_exp_props.sv \
                $(SYS_DV_DIR)/formal/cm_exp_bind.sv \
                $(SYS_DV_DIR)/formal/cm_fuse_mac_props.sv \
                $(SYS_DV_DIR)/formal/cm_fuse_mac_bind.sv \
                $(SYS_DV_DIR)/formal/cm_fuse_top_props.sv \
                $(SYS_DV_DIR)/formal/cm_fuse_top_bind.sv \
                $(SYS_DIR)/cm_sys_tb_top.sv

# The MBIST's macro model, tables and reference model; the fuse macro and
# fuse reference model
SYS_CPP_SRC  := $(SYS_DIR)/cm_sys_main.cpp \
                $(SYS_DIR)/cm_sys_harness.cpp \
                $(SYS_DIR)/tests_sys.cpp \
                $(SYS_DV_DIR)/cpp/cm_macro_model.cpp \
                $(SYS_DV_DIR)/cpp/cm_mem_cfg.cpp \
                $(SYS_DV_DIR)/model/cm_ref_model.cpp \
                $(SYS_DV_DIR)/fuse/cpp/cm_fuse_macro.cpp \
                $(SYS_DV_DIR)/fuse/model/cm_fuse_model.cpp
SYS_CPP_DEPS  = $(SYS_CPP_SRC) $(wildcard $(SYS_DIR)/*.h) $(wildcard $(SYS_DV_DIR)/cpp/cm_m*.h) \
                $(SYS_DV_DIR)/cpp/cm_wide_port.h $(SYS_DV_DIR)/cpp/cm_runner.h \
                $(wildcard $(SYS_DV_DIR)/model/cm_ref_model.h) $(wildcard $(SYS_DV_DIR)/fuse/cpp/*.h) \
                $(wildcard $(SYS_DV_DIR)/fuse/model/*.h)
SYS_CPP_INC   = -I$(abspath $(SYS_DIR)) -I$(abspath $(SYS_DV_DIR)/cpp) \
                -I$(abspath $(SYS_DV_DIR)/model) -I$(abspath $(SYS_DV_DIR)/fuse/cpp) \
                -I$(abspath $(SYS_DV_DIR)/fuse/model)

SYS_VFLAGS    = --cc --exe --build -j $(SYS_JOBS) \
                --top-module cm_sys_tb_top --prefix Vcm_sys_tb_top \
                --assert --x-assign unique --x-initial unique \
                -I$(SYS_RTL_DIR) $(wildcard $(SYS_RTL_DIR)/cm_lint_waivers.vlt) \
                -CFLAGS "-O2 -std=c++17 $(SYS_CPP_INC)" \
                -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

SYS_RUN_ARGS  = +verilator+rand+reset+2 +verilator+seed+$(1) +seed=$(1)

SYS_BIN := $(SYS_BUILD)/Vcm_sys_tb_top
SYS_TB_DEPS = $(SYS_RTL_LIST) $(SYS_RTL_SRC) $(SYS_TB_SRC) $(SYS_CPP_DEPS) $(SYS_RTL_DIR)/cm_assert.svh

# =============================================================================
# Build
# =============================================================================
$(SYS_BIN): $(SYS_TB_DEPS)
	@mkdir -p $(SYS_BUILD)
	$(VERILATOR) $(SYS_VFLAGS) --Mdir $(SYS_BUILD) $(SYS_RTL_SRC) $(SYS_TB_SRC) \
	  $(abspath $(SYS_CPP_SRC))

# =============================================================================
# Targets
# =============================================================================
.PHONY: sys-build sys-test sys-list

sys-build: $(SYS_BIN)

sys-list: $(SYS_BIN)
	@$(SYS_BIN) --list

# Every seed runs; the target fails at the end when any run failed
sys-test: $(SYS_BIN)
	@status=0; \
	for s in $(SYS_SEEDS); do \
	  echo "seed $$s"; \
	  $(SYS_BIN) $(call SYS_RUN_ARGS,$$s) $(SYS_TESTS) || status=1; \
	done; \
	exit $$status
