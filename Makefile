# =============================================================================
# Makefile : lint, elaboration, tests, mutants and synthesis
# =============================================================================

BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= $(shell nproc)

# Shipped builds: file list and top module
BUILDS          := cm_mbist_top cm_mbist_collar cm_mbist_tbus_stage cm_fuse_top
LINT_WAIVERS    := rtl/cm_lint_waivers.vlt
# The package is shared by every build, and each build uses a subset of it.
# Outputs connected by name to nothing are left open on purpose.
SLANG_WAIVERS   := -Wno-unused-package-parameter -Wno-unused-package-subroutine \
                   -Wno-unused-package-typedef -Wno-empty-output-connection

.PHONY: all lint elab test mutants clean $(addprefix lint-,$(BUILDS))

all: lint elab test

# =============================================================================
# Lint
# =============================================================================
lint: $(addprefix lint-,$(BUILDS))

define LINT_RULE
lint-$(1):
	$(VERILATOR) --lint-only -Wall -Wpedantic $(LINT_WAIVERS) -F rtl/$(1).f --top-module $(1)
	$(SLANG) --quiet -Weverything $(SLANG_WAIVERS) -F rtl/$(1).f --top $(1)
endef
$(foreach build,$(BUILDS),$(eval $(call LINT_RULE,$(build))))

# =============================================================================
# Elaboration
# =============================================================================
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Tests
# =============================================================================
# Top-level tests on the test and chip tables, sequencer bench, model and
# decoder self-checks, compression ratio, and the analyzer bench with its
# repair rate
include dv/dv.mk
include dv/diag.mk
include dv/bira/bira.mk
include dv/fuse/fuse.mk
include dv/fuse/sys/sys.mk
include dv/coverage.mk

test: dv-test fuse-header-check

# One pool runs every run of the plan, each test of a table or bench in a
# process of its own. The runs of the test table, the sequencer bench, the
# analyzer's coverage maps, the fuse controller builds and the system bench
# are instrumented, so make coverage reports on their data without running
# them again.
.PHONY: dv-test

dv-test: $(TEST_BINS)
	@$(COV_CLEAR)
	@status=0; \
	$(call TEST_POOL,test,$(TEST_OUT),$(TEST_PLAN)) || status=1; \
	$(COV_MARK); \
	exit $$status

# =============================================================================
# Coverage, formal proofs and synthesis
# =============================================================================
include dv/formal/formal.mk
include syn/synth.mk
include dv/gl.mk

# =============================================================================
# Mutants
# =============================================================================
mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
	  --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
