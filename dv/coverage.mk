# =============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# =============================================================================

# Reuses the sources and flags of dv.mk, diag.mk, bira.mk, fuse.mk and sys.mk
ifndef DV_TEST_BIN
$(error coverage.mk needs the variables of dv.mk: include dv/dv.mk first)
endif
ifndef BIRA_BIN
$(error coverage.mk needs the variables of bira.mk: include dv/bira/bira.mk first)
endif
ifndef FUSE_BUILDS
$(error coverage.mk needs the variables of fuse.mk: include dv/fuse/fuse.mk first)
endif
ifndef SYS_BIN
$(error coverage.mk needs the variables of sys.mk: include dv/fuse/sys/sys.mk first)
endif

COV_MK             := $(lastword $(MAKEFILE_LIST))
COV_DIR            := $(DV_DIR)/coverage
COV_BUILD          ?= $(abspath $(or $(BUILD),$(DV_DIR)/../build)/cov)
COV_MIN            ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# The analyzer bench's directed tests and 1,000 random maps reach every line,
# arm and cover point that 10,000 maps reach; the repair rate itself is
# measured by the plain bench in make test
COV_BIRA_MAPS      ?= 1000

COV_HOOK_SV        := $(COV_DIR)/cm_cov_hook.sv
COV_HOOK_CPP       := $(COV_DIR)/cm_cov_hook.cpp
COV_REPORT         := $(COV_DIR)/report_coverage.py
COV_EXCLUDE        := $(COV_DIR)/exclusions.txt

# Testbench files carry no coverage points. Files are matched by name, because
# the RTL is reached through dv/../rtl in these builds. Coverage counters keep
# Verilator from splitting combinational blocks, so it reports loops through
# them (UNOPTFLAT) that the plain builds do not have; the warning only costs
# evaluation speed.
COV_VLT      := $(COV_BUILD)/cm_cov_scope.vlt
COV_VFLAGS    = --coverage-line --coverage-user $(COV_VLT)

$(COV_VLT): $(COV_MK)
	@mkdir -p $(COV_BUILD)
	@printf '%s\n' '`verilator_config' \
	  'lint_off -rule UNOPTFLAT' \
	  'coverage_off -file "*cm_tb_*"' \
	  'coverage_off -file "*cm_seq_tb*"' \
	  'coverage_off -file "*cm_bira_tb*"' \
	  'coverage_off -file "*cm_fuse_tb*"' \
	  'coverage_off -file "*cm_sys_tb*"' \
	  'coverage_off -file "*cm_cov_hook*"' \
	  'coverage_off -file "*formal/cm_*"' > $@

# The system bench counts for the fuse controller only. Its MBIST units are
# left uncounted, which keeps its runs fast; the wrappers that both share stay
# counted, and the report keeps only their instances inside the fuse
# controller.
COV_SYS_VLT   := $(COV_BUILD)/cm_cov_scope_sys.vlt

$(COV_SYS_VLT): $(COV_VLT)
	@{ cat $<; echo 'coverage_off -file "*cm_mbist_*"'; } > $@

# =============================================================================
# Instrumented binaries
# =============================================================================
COV_TABLE_BIN := $(COV_BUILD)/table/Vcm_tb_top
COV_SEQ_BIN   := $(COV_BUILD)/seq/Vcm_seq_tb
COV_BIRA_BIN  := $(COV_BUILD)/bira/Vcm_bira_tb
COV_FUSE_BIN   = $(COV_BUILD)/fuse_$(1)/Vcm_fuse_tb_top
COV_SYS_BIN   := $(COV_BUILD)/sys/Vcm_sys_tb_top
COV_BINS       = $(COV_TABLE_BIN) $(COV_SEQ_BIN) $(COV_BIRA_BIN) \
                 $(foreach b,$(FUSE_BUILDS),$(call COV_FUSE_BIN,$(b))) $(COV_SYS_BIN)
COV_HOOK_DEP  := $(COV_HOOK_SV) $(COV_HOOK_CPP) $(COV_VLT)

$(COV_TABLE_BIN): $(DV_TB_DEPS) $(COV_HOOK_DEP)
	@mkdir -p $(COV_BUILD)/table
	$(VERILATOR) $(DV_VFLAGS) $(COV_VFLAGS) +define+CM_COV_BIND=cm_tb_top \
	  -GTABLE_SEL=0 -CFLAGS -DCM_TABLE_SEL=0 --Mdir $(COV_BUILD)/table \
	  $(DV_RTL_SRC) $(DV_TB_SRC) $(COV_HOOK_SV) $(abspath $(DV_CPP_SRC) $(COV_HOOK_CPP)) \
	  > $(COV_BUILD)/table.build.log

$(COV_SEQ_BIN): $(DV_SEQ_DEPS) $(COV_HOOK_DEP)
	@mkdir -p $(COV_BUILD)/seq
	$(VERILATOR) $(DV_SEQ_VFLAGS) $(COV_VFLAGS) +define+CM_COV_BIND=cm_seq_tb \
	  --Mdir $(COV_BUILD)/seq $(DV_SEQ_RTL_SRC) $(DV_DIR)/seq/cm_seq_tb.sv $(COV_HOOK_SV) \
	  $(abspath $(DV_SEQ_CPP_SRC) $(COV_HOOK_CPP)) > $(COV_BUILD)/seq.build.log

$(COV_BIRA_BIN): $(BIRA_RTL_SRC) $(BIRA_TB_SRC) $(BIRA_CPP_SRC) $(BIRA_CPP_HDR) \
                 $(BIRA_RTL)/cm_assert.svh $(COV_HOOK_DEP)
	@mkdir -p $(COV_BUILD)/bira
	$(VERILATOR) $(BIRA_VFLAGS) $(COV_VFLAGS) +define+CM_COV_BIND=cm_bira_tb \
	  --Mdir $(COV_BUILD)/bira $(BIRA_RTL_SRC) $(BIRA_TB_SRC) $(COV_HOOK_SV) \
	  $(abspath $(BIRA_CPP_SRC) $(COV_HOOK_CPP)) > $(COV_BUILD)/bira.build.log

# Instrumented twins of the fuse controller builds, with the same parameters
define COV_FUSE_RULE
$(call COV_FUSE_BIN,$(1)): $(FUSE_TB_DEPS) $(COV_HOOK_DEP)
	@mkdir -p $(COV_BUILD)/fuse_$(1)
	$(VERILATOR) $(FUSE_VFLAGS) $(COV_VFLAGS) +define+CM_COV_BIND=cm_fuse_tb_top \
	  $(FUSE_PARAMS_$(1)) -CFLAGS $(FUSE_DEFS_$(1)) --Mdir $(COV_BUILD)/fuse_$(1) \
	  $(FUSE_RTL_SRC) $(FUSE_TB_SRC) $(COV_HOOK_SV) $(abspath $(FUSE_CPP_SRC) $(COV_HOOK_CPP)) \
	  > $(COV_BUILD)/fuse_$(1).build.log
endef
$(foreach b,$(FUSE_BUILDS),$(eval $(call COV_FUSE_RULE,$(b))))

$(COV_SYS_BIN): $(SYS_TB_DEPS) $(COV_HOOK_DEP) $(COV_SYS_VLT)
	@mkdir -p $(COV_BUILD)/sys
	$(VERILATOR) $(SYS_VFLAGS) --coverage-line --coverage-user $(COV_SYS_VLT) \
	  +define+CM_COV_BIND=cm_sys_tb_top --Mdir $(COV_BUILD)/sys $(SYS_RTL_SRC) $(SYS_TB_SRC) \
	  $(COV_HOOK_SV) $(abspath $(SYS_CPP_SRC) $(COV_HOOK_CPP)) > $(COV_BUILD)/sys.build.log

# =============================================================================
# Runs
# =============================================================================
# One process per top-level test of the test table, plus the sequencer and
# analyzer benches, and one per test of each fuse controller build and of the
# system bench at each seed. These runs are the self-checking runs of the test
# table, the sequencer bench, the fuse controller builds and the system bench
# in make test, which leaves their data behind. Each run leaves a log in the
# test folder and data files named after it.
COV_DAT   := $(COV_BUILD)/dat
COV_FILE   = +verilator+coverage+file+$(COV_DAT)/{name}.dat
COV_PLAN   = $(call TEST_EACH,table,$(COV_TABLE_BIN),$(DV_RUN_ARGS) $(COV_FILE)) \
             $(call TEST_ONE,seq,$(COV_SEQ_BIN) $(DV_RUN_ARGS) +cases=$(DV_CASES) $(COV_FILE)) \
             $(call TEST_ONE,bira_cov,$(COV_BIRA_BIN) +verilator+rand+reset+2 \
               +verilator+seed+$(BIRA_SEED) --maps $(COV_BIRA_MAPS) --seed $(BIRA_SEED) $(COV_FILE)) \
             $(foreach b,$(FUSE_BUILDS),$(call TEST_EACH,fuse_$(b),$(call COV_FUSE_BIN,$(b)), \
               $(FUSE_RUN_ARGS) $(COV_FILE))) \
             $(foreach s,$(SYS_SEEDS),$(call TEST_EACH,sys_$(s),$(COV_SYS_BIN), \
               $(call SYS_RUN_ARGS,$(s)) $(COV_FILE)))

# Blocks of the report: name, runs and RTL file lists. The fuse controller
# counts only inside its instances in the fuse and system benches, since the
# system bench holds the MBIST units' instances of the shared wrappers too.
COV_MBIST_SUITES := table seq bira_cov
COV_FUSE_SUITES  := $(addprefix fuse_,$(FUSE_BUILDS)) $(addprefix sys_,$(SYS_SEEDS))
COV_FUSE_SCOPE   := u_dut u_fuse
COV_EMPTY        :=
COV_COMMA        := ,
COV_JOIN          = $(subst $(COV_EMPTY) $(COV_EMPTY),$(COV_COMMA),$(strip $(1)))
COV_BLOCKS        = --block mbist suites=$(call COV_JOIN,$(COV_MBIST_SUITES)) \
                      lists=$(call COV_JOIN,$(DV_RTL_LIST)) \
                    --block fuse suites=$(call COV_JOIN,$(COV_FUSE_SUITES)) \
                      lists=$(FUSE_RTL_DIR)/cm_fuse_top.f scope=$(call COV_JOIN,$(COV_FUSE_SCOPE))


TEST_BINS += $(COV_BINS)
TEST_PLAN += $(COV_PLAN)

# The stamp holds the plan of the runs whose data is in place. Data counts as
# current only when the plan is the same and no instrumented binary is newer
# than the stamp. Every pool that runs the plan clears the data and the stamp
# first, so a run cut short leaves no stamp.
COV_STAMP := $(COV_BUILD)/data.stamp
COV_CLEAR  = rm -rf $(COV_DAT) $(COV_STAMP) && mkdir -p $(COV_DAT)
COV_MARK   = { $(COV_PLAN) } > $(COV_STAMP)
COV_FRESH  = test -f $(COV_STAMP) && { $(COV_PLAN) } | cmp -s - $(COV_STAMP) && \
             test -z "$$(find $(COV_BINS) -newer $(COV_STAMP) 2>&1)"

COV_REPORT_RUN = python3 $(COV_REPORT) --runs $(TEST_OUT)/runs.txt $(COV_BLOCKS) \
                   --dat $(COV_DAT) --log $(TEST_OUT)/log --rtl $(DV_RTL_DIR) \
                   --exclusions $(COV_EXCLUDE) --out $(COV_BUILD) --min $(COV_MIN) \
                   --verilator-coverage $(VERILATOR_COVERAGE)

.PHONY: coverage coverage-build coverage-run coverage-report

coverage-build: $(COV_BINS)

# Runs the coverage plan anew. Test failures belong to the test target: they
# are listed by the report, and the coverage they reached still counts.
coverage-run: $(COV_BINS)
	@$(COV_CLEAR)
	@$(call TEST_POOL,coverage,$(TEST_OUT),$(COV_PLAN)) || true
	@$(COV_MARK)

# Reports on the data of make test where it is current, and runs the plan
# first where it is missing or stale
coverage: $(COV_BINS)
	@if $(COV_FRESH); then \
	  echo "coverage: data of the last run of make test"; \
	else \
	  $(MAKE) --no-print-directory coverage-run; \
	fi
	$(COV_REPORT_RUN)

# Reports on the data in place, without running; fails when it is missing or
# stale
coverage-report: $(COV_BINS)
	@$(COV_FRESH) || { echo "coverage: ERROR no current data; run make test or make coverage"; exit 1; }
	$(COV_REPORT_RUN)
