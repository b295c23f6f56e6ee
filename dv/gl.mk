# =============================================================================
# gl.mk : gate-level runs of the synthesized controller
# =============================================================================

GL_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))/gl
GL_BUILD    ?= $(abspath $(or $(BUILD),build)/gl)
IVERILOG    ?= iverilog
VVP         ?= vvp

# Netlist under test: the synthesis result of make synth-controller by
# default, or the routed 6_final.v of the same run
GL_SYN_DIR  ?= $(abspath $(or $(SYN_BUILD),$(or $(BUILD),build)/syn))
GL_RESULTS  ?= $(GL_SYN_DIR)/controller/results/ihp-sg13g2/cm_mbist_top/base
GL_NETLIST  ?= $(GL_RESULTS)/1_2_yosys.v

GL_CELLS       = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GL_LIBERTY     = $(GL_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
GL_CELL_MODELS = $(GL_CELLS)/verilog/sg13g2_stdcell.v $(GL_CELLS)/verilog/sg13g2_udp.v

.PHONY: gl-test gl-x gl-tools gl-force

gl-tools:
	@for tool in $(VERILATOR) $(YOSYS) $(IVERILOG) $(VVP); do \
	  command -v $$tool > /dev/null || { echo "gl: $$tool not found"; exit 1; }; \
	done
	@for file in $(GL_LIBERTY) $(GL_CELL_MODELS); do \
	  test -f $$file || { echo "gl: cell library file $$file not found (PDK_ROOT)"; exit 1; }; \
	done

$(GL_NETLIST):
	@echo "gl: netlist $@ not found; run make synth-controller first, or set GL_NETLIST"
	@exit 1

# Path of the netlist of the last build, rewritten only when GL_NETLIST
# names another file, so that an older netlist is never left in place
GL_STAMP := $(GL_BUILD)/netlist.path

$(GL_STAMP): gl-force
	@mkdir -p $(dir $@)
	@echo "$(GL_NETLIST)" | cmp -s - $@ || echo "$(GL_NETLIST)" > $@

# =============================================================================
# Netlist test in the Verilator harness
# =============================================================================
# Verilator runs the combinational cell models of the PDK but not its
# sequential UDPs (a flop never takes D), so the netlist is rebuilt from
# the Liberty functions of every cell. The clock gate has no function there
# (its latch is a state table), so sg13g2_lgcp_1 keeps the PDK model, whose
# level-sensitive latch UDP Verilator does simulate.
GL_FUNC := $(GL_BUILD)/func/cm_mbist_top_netlist.v

$(GL_FUNC): $(GL_NETLIST) $(GL_STAMP) | gl-tools
	@mkdir -p $(dir $@)
	TMPDIR=/tmp $(YOSYS) -q -l $(GL_BUILD)/func/yosys.log -p " \
	  read_liberty -lib $(GL_LIBERTY); \
	  read_liberty -overwrite -ignore_miss_func $(GL_LIBERTY); \
	  read_verilog $(GL_NETLIST); \
	  hierarchy -check -top cm_mbist_top; \
	  setattr -mod -unset keep_hierarchy; \
	  flatten -noscopeinfo; \
	  opt_clean -purge; \
	  select -assert-none t:sg13g2_* t:sg13g2_lgcp_1 %d; \
	  rename cm_mbist_top cm_mbist_top_netlist; \
	  write_verilog -noattr $@"

GL_RTL_SRC  = $(DV_RTL_DIR)/cm_repair_pkg.sv $(DV_RTL_DIR)/cm_mbist_pkg.sv $(DV_RTL_DIR)/cm_mbist_chip_pkg.sv \
              $(filter-out %/cm_mbist_pkg.sv %/cm_repair_pkg.sv,$(addprefix $(DV_RTL_DIR)/,$(shell awk \
                '!/^[[:space:]]*(\#|\/\/|\+)/ && NF && !seen[$$1]++ { print $$1 }' \
                $(DV_RTL_DIR)/cm_mbist_collar.f $(DV_RTL_DIR)/cm_mbist_tbus_stage.f 2>/dev/null)))
# The checkers of the formal proofs bind into units that the netlist no
# longer has
GL_TB_SRC   = $(filter-out $(DV_CHECK_SRC),$(DV_TB_SRC)) $(GL_DIR)/cm_gl_mbist_top.sv
GL_CPP_SRC  = $(DV_DIR)/cpp/cm_main.cpp \
              $(DV_DIR)/cpp/cm_harness.cpp \
              $(DV_DIR)/cpp/cm_macro_model.cpp \
              $(DV_DIR)/cpp/cm_mem_cfg.cpp \
              $(DV_DIR)/model/cm_ref_model.cpp \
              $(GL_DIR)/cm_gl_tests.cpp

# Cell library: timing checks are ignored, and only its files carry a
# timescale. The register files' latch cells become latches of the
# functional netlist, which are intended.
GL_VFLAGS   = -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-LATCH

GL_BIN   := $(GL_BUILD)/sim/Vcm_tb_top
GL_TESTS ?= gl_march_production

$(GL_BIN): $(GL_FUNC) $(GL_RTL_SRC) $(GL_TB_SRC) $(GL_CPP_SRC) $(wildcard $(DV_DIR)/cpp/*.h) \
           $(wildcard $(DV_DIR)/model/*.h) $(DV_RTL_DIR)/cm_assert.svh | gl-tools
	@mkdir -p $(GL_BUILD)/sim
	$(VERILATOR) $(DV_VFLAGS) $(GL_VFLAGS) -GTABLE_SEL=1 -CFLAGS -DCM_TABLE_SEL=1 \
	  --Mdir $(GL_BUILD)/sim $(GL_RTL_SRC) $(GL_TB_SRC) $(GL_FUNC) $(GL_CELL_MODELS) \
	  $(abspath $(GL_CPP_SRC))

gl-test: $(GL_BIN)
	$(GL_BIN) $(DV_RUN_ARGS) $(GL_TESTS)

# =============================================================================
# Reset from unknown state in Icarus
# =============================================================================
GL_X_VVP := $(GL_BUILD)/x/cm_gl_x_tb.vvp
GL_X_LOG := $(GL_BUILD)/x/cm_gl_x_tb.log

# Every cell of the library reports its edge-sensitive ifnone paths as not
# supported, although -gno-specify drops them; those lines are filtered out
$(GL_X_VVP): $(GL_NETLIST) $(GL_STAMP) $(GL_DIR)/cm_gl_x_tb.sv $(DV_RTL_DIR)/cm_repair_pkg.sv $(DV_RTL_DIR)/cm_mbist_pkg.sv | gl-tools
	@mkdir -p $(dir $@)
	$(IVERILOG) -g2012 -gno-specify -s cm_gl_x_tb -o $@ $(DV_RTL_DIR)/cm_repair_pkg.sv $(DV_RTL_DIR)/cm_mbist_pkg.sv \
	  $(GL_DIR)/cm_gl_x_tb.sv $(GL_NETLIST) $(GL_CELL_MODELS) > $(GL_BUILD)/x/iverilog.log 2>&1; \
	  status=$$?; \
	  grep -v "sorry: ifnone with an edge-sensitive path is not supported" \
	    $(GL_BUILD)/x/iverilog.log || true; \
	  exit $$status

# The run passes only with exit code 0 and the final pass line in its log;
# the time limit catches a zero-delay loop, which stops simulated time
gl-x: $(GL_X_VVP)
	timeout 600 $(VVP) -n $(GL_X_VVP) > $(GL_X_LOG) 2>&1; status=$$?; cat $(GL_X_LOG); \
	  test $$status -eq 0 && grep -q "^gl-x: PASS" $(GL_X_LOG)

# =============================================================================
# Fuse controller netlist
# =============================================================================
# The synthesis result of make synth-fuse by default, or the routed
# 6_final.v of the same run. The netlist has the default parameters, which
# are the chip build of the fuse testbench.
GL_FUSE_BUILD   ?= $(GL_BUILD)/fuse
GL_FUSE_RESULTS ?= $(GL_SYN_DIR)/fuse/results/ihp-sg13g2/cm_fuse_top/base
GL_FUSE_NETLIST ?= $(GL_FUSE_RESULTS)/1_2_yosys.v
GL_FUSE_STAMP   := $(GL_FUSE_BUILD)/netlist.path
GL_FUSE_FUNC    := $(GL_FUSE_BUILD)/func/cm_fuse_top_netlist.v

.PHONY: gl-test-fuse gl-x-fuse

$(GL_FUSE_NETLIST):
	@echo "gl: netlist $@ not found; run make synth-fuse first, or set GL_FUSE_NETLIST"
	@exit 1

$(GL_FUSE_STAMP): gl-force
	@mkdir -p $(dir $@)
	@echo "$(GL_FUSE_NETLIST)" | cmp -s - $@ || echo "$(GL_FUSE_NETLIST)" > $@

# Rebuilt from the Liberty functions as the controller's netlist is; the
# routed netlist's fill, tap and antenna cells have no function and no
# ports, and are dropped
$(GL_FUSE_FUNC): $(GL_FUSE_NETLIST) $(GL_FUSE_STAMP) | gl-tools
	@mkdir -p $(dir $@)
	TMPDIR=/tmp $(YOSYS) -q -l $(GL_FUSE_BUILD)/func/yosys.log -p " \
	  read_liberty -lib $(GL_LIBERTY); \
	  read_liberty -overwrite -ignore_miss_func $(GL_LIBERTY); \
	  read_verilog $(GL_FUSE_NETLIST); \
	  hierarchy -check -top cm_fuse_top; \
	  setattr -mod -unset keep_hierarchy; \
	  flatten -noscopeinfo; \
	  opt_clean -purge; \
	  select -assert-none t:sg13g2_* t:sg13g2_lgcp_1 %d; \
	  rename cm_fuse_top cm_fuse_top_netlist; \
	  write_verilog -noattr $@"

# =============================================================================
# Fuse netlist tests in the fuse controller's Verilator harness
# =============================================================================
# The load and program tests of the RTL testbench are built in as well, so
# that any chip-build test can run on the netlist by name. Of the RTL only
# the packages are read.
GL_FUSE_RTL_SRC = $(filter %_pkg.sv,$(FUSE_RTL_SRC))
# The checkers of the formal proofs bind into units that the netlist no
# longer has
GL_FUSE_TB_SRC  = $(filter-out %_props.sv %_bind.sv,$(FUSE_TB_SRC)) $(GL_DIR)/cm_gl_fuse_top.sv
GL_FUSE_CPP_SRC = $(FUSE_DIR)/cpp/cm_fuse_main.cpp \
                  $(FUSE_DIR)/cpp/cm_fuse_harness.cpp \
                  $(FUSE_DIR)/cpp/tests_fuse_load.cpp \
                  $(FUSE_DIR)/cpp/tests_fuse_program.cpp \
                  $(FUSE_MODEL_SRC) \
                  $(GL_DIR)/cm_gl_fuse_tests.cpp

# Every test that the netlist build holds when empty
GL_FUSE_BIN   := $(GL_FUSE_BUILD)/sim/Vcm_fuse_tb_top
GL_FUSE_TESTS ?=

$(GL_FUSE_BIN): $(GL_FUSE_FUNC) $(GL_FUSE_RTL_SRC) $(GL_FUSE_TB_SRC) $(GL_FUSE_CPP_SRC) \
                $(wildcard $(FUSE_DIR)/cpp/*.h) $(wildcard $(FUSE_DIR)/model/*.h) \
                $(FUSE_RTL_DIR)/cm_assert.svh | gl-tools
	@mkdir -p $(GL_FUSE_BUILD)/sim
	$(VERILATOR) $(FUSE_VFLAGS) $(GL_VFLAGS) $(FUSE_PARAMS_chip) -CFLAGS $(FUSE_DEFS_chip) \
	  --Mdir $(GL_FUSE_BUILD)/sim $(GL_FUSE_RTL_SRC) $(GL_FUSE_TB_SRC) $(GL_FUSE_FUNC) \
	  $(GL_CELL_MODELS) $(abspath $(GL_FUSE_CPP_SRC))

gl-test-fuse: $(GL_FUSE_BIN)
	$(GL_FUSE_BIN) $(FUSE_RUN_ARGS) $(GL_FUSE_TESTS)

# =============================================================================
# Fuse netlist reset from unknown state in Icarus
# =============================================================================
GL_FUSE_X_VVP := $(GL_FUSE_BUILD)/x/cm_gl_fuse_x_tb.vvp
GL_FUSE_X_LOG := $(GL_FUSE_BUILD)/x/cm_gl_fuse_x_tb.log

$(GL_FUSE_X_VVP): $(GL_FUSE_NETLIST) $(GL_FUSE_STAMP) $(GL_DIR)/cm_gl_fuse_x_tb.sv $(FUSE_RTL_DIR)/cm_repair_pkg.sv | gl-tools
	@mkdir -p $(dir $@)
	$(IVERILOG) -g2012 -gno-specify -s cm_gl_fuse_x_tb -o $@ $(FUSE_RTL_DIR)/cm_repair_pkg.sv \
	  $(GL_DIR)/cm_gl_fuse_x_tb.sv $(GL_FUSE_NETLIST) $(GL_CELL_MODELS) > $(GL_FUSE_BUILD)/x/iverilog.log 2>&1; \
	  status=$$?; \
	  grep -v "sorry: ifnone with an edge-sensitive path is not supported" \
	    $(GL_FUSE_BUILD)/x/iverilog.log || true; \
	  exit $$status

gl-x-fuse: $(GL_FUSE_X_VVP)
	timeout 600 $(VVP) -n $(GL_FUSE_X_VVP) > $(GL_FUSE_X_LOG) 2>&1; status=$$?; cat $(GL_FUSE_X_LOG); \
	  test $$status -eq 0 && grep -q "^gl-x-fuse: PASS" $(GL_FUSE_X_LOG)
