# =============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# =============================================================================

# Reuses the sources and flags of dv.mk, diag.mk and bira.mk
ifndef DV_TEST_BIN
$(error coverage.mk needs the variables of dv.mk: include dv/dv.mk first)
endif
ifndef BIRA_BIN
$(error coverage.mk needs the variables of bira.mk: include dv/bira/bira.mk first)
endif

COV_MK             := $(lastword $(MAKEFILE_LIST))
COV_DIR            := $(DV_DIR)/coverage
COV_BUILD          ?= $(abspath $(or $(BUILD),$(DV_DIR)/../build)/cov)
COV_JOBS           ?= $(DV_JOBS)
COV_MIN            ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# The analyzer bench's directed tests and 1,000 random maps reach every line,
# arm and cover point that 10,000 maps reach; the repair rate itself is
# measured by the test target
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
	  'coverage_off -file "*cm_cov_hook*"' \
	  'coverage_off -file "*formal/cm_*"' > $@

# =============================================================================
# Instrumented binaries
# =============================================================================
COV_TABLE_BIN := $(COV_BUILD)/table/Vcm_tb_top
COV_SEQ_BIN   := $(COV_BUILD)/seq/Vcm_seq_tb
COV_BIRA_BIN  := $(COV_BUILD)/bira/Vcm_bira_tb
COV_HOOK_DEP  := $(COV_HOOK_SV) $(COV_HOOK_CPP) $(COV_VLT)

$(COV_TABLE_BIN): $(DV_RTL_LIST) $(DV_RTL_SRC) $(DV_TB_SRC) $(DV_CPP_SRC) $(wildcard $(DV_DIR)/cpp/*.h) \
                  $(wildcard $(DV_DIR)/model/*.h) $(DV_RTL_DIR)/cm_assert.svh $(COV_HOOK_DEP)
	@mkdir -p $(COV_BUILD)/table
	$(VERILATOR) $(DV_VFLAGS) $(COV_VFLAGS) +define+CM_COV_BIND=cm_tb_top \
	  -GTABLE_SEL=0 -CFLAGS -DCM_TABLE_SEL=0 --Mdir $(COV_BUILD)/table \
	  $(DV_RTL_SRC) $(DV_TB_SRC) $(COV_HOOK_SV) $(abspath $(DV_CPP_SRC) $(COV_HOOK_CPP)) \
	  > $(COV_BUILD)/table.build.log

$(COV_SEQ_BIN): $(DV_SEQ_RTL_SRC) $(DV_DIR)/seq/cm_seq_tb.sv $(DV_SEQ_CPP_SRC) \
                $(wildcard $(DV_DIR)/model/*.h) $(wildcard $(DV_DIR)/cpp/cm_m*.h) \
                $(DV_RTL_DIR)/cm_assert.svh $(COV_HOOK_DEP)
	@mkdir -p $(COV_BUILD)/seq
	$(VERILATOR) --cc --exe --build -j $(DV_JOBS) --top-module cm_seq_tb --prefix Vcm_seq_tb \
	  --assert --x-assign unique --x-initial unique -I$(DV_RTL_DIR) \
	  $(COV_VFLAGS) +define+CM_COV_BIND=cm_seq_tb \
	  -CFLAGS "-O2 -std=c++17 $(DV_CPP_INC)" \
	  --Mdir $(COV_BUILD)/seq $(DV_SEQ_RTL_SRC) $(DV_DIR)/seq/cm_seq_tb.sv $(COV_HOOK_SV) \
	  $(abspath $(DV_SEQ_CPP_SRC) $(COV_HOOK_CPP)) > $(COV_BUILD)/seq.build.log

$(COV_BIRA_BIN): $(BIRA_RTL_SRC) $(BIRA_TB_SRC) $(BIRA_CPP_SRC) $(BIRA_CPP_HDR) \
                 $(BIRA_RTL)/cm_assert.svh $(COV_HOOK_DEP)
	@mkdir -p $(COV_BUILD)/bira
	$(VERILATOR) $(BIRA_VFLAGS) $(COV_VFLAGS) +define+CM_COV_BIND=cm_bira_tb \
	  --Mdir $(COV_BUILD)/bira $(BIRA_RTL_SRC) $(BIRA_TB_SRC) $(COV_HOOK_SV) \
	  $(abspath $(BIRA_CPP_SRC) $(COV_HOOK_CPP)) > $(COV_BUILD)/bira.build.log

# =============================================================================
# Runs
# =============================================================================
# One process per top-level test, plus the sequencer and analyzer benches, in
# parallel. Each run leaves a log and its data files named after it. Test
# failures belong to the test target: they are listed by the report, and the
# coverage they reached still counts.
COV_DAT  := $(COV_BUILD)/dat
COV_LOG  := $(COV_BUILD)/log
COV_RUNS := $(COV_BUILD)/runs.txt

COV_RUN_ONE = file=+verilator+coverage+file+$(COV_DAT)/$$0.dat; begin=$$(date +%s); \
  case "$$0" in \
  seq)     $(COV_SEQ_BIN) $(DV_RUN_ARGS) +cases=$(DV_CASES) $$file ;; \
  bira)    $(COV_BIRA_BIN) +verilator+rand+reset+2 +verilator+seed+$(BIRA_SEED) \
             --maps $(COV_BIRA_MAPS) --seed $(BIRA_SEED) $$file ;; \
  table.*) $(COV_TABLE_BIN) $(DV_RUN_ARGS) +test=$${0\#table.} $$file ;; \
  *)       echo "unknown run $$0" ;; \
  esac > $(COV_LOG)/$$0.log 2>&1; \
  echo $$(( $$(date +%s) - begin )) > $(COV_LOG)/$$0.time

.PHONY: coverage coverage-build coverage-run coverage-report

coverage-build: $(COV_TABLE_BIN) $(COV_SEQ_BIN) $(COV_BIRA_BIN)

# Runs start longest first, by their times in the previous run where there is
# one, and new runs before every known one
coverage-run: coverage-build
	@$(COV_TABLE_BIN) --list > $(COV_BUILD)/table.list
	@test -s $(COV_BUILD)/table.list
	@{ echo bira; echo seq; sed 's/^/table./' $(COV_BUILD)/table.list; } | \
	  while read run; do \
	    echo "$$(cat $(COV_LOG)/$$run.time 2>/dev/null || echo 999999) $$run"; \
	  done | sort -s -k1,1nr | cut -d' ' -f2 > $(COV_RUNS)
	@rm -rf $(COV_DAT) $(COV_LOG)
	@mkdir -p $(COV_DAT) $(COV_LOG)
	@echo "coverage: $$(wc -l < $(COV_RUNS)) runs on $(COV_JOBS) processes"
	@start=$$(date +%s); \
	xargs -P $(COV_JOBS) -n 1 sh -c '$(COV_RUN_ONE)' < $(COV_RUNS); \
	echo "coverage: runs took $$(( $$(date +%s) - start )) s" | tee $(COV_BUILD)/run_time.txt

COV_REPORT_RUN = python3 $(COV_REPORT) --runs $(COV_RUNS) --dat $(COV_DAT) --log $(COV_LOG) \
                   --rtl $(DV_RTL_DIR) --exclusions $(COV_EXCLUDE) --out $(COV_BUILD) \
                   --min $(COV_MIN) --verilator-coverage $(VERILATOR_COVERAGE)

# Report on the data of the last run, without running again
coverage-report:
	$(COV_REPORT_RUN)

coverage: coverage-run
	$(COV_REPORT_RUN)
