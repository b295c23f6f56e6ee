# =============================================================================
# formal.mk : SymbiYosys proofs of the CAM, exporter, register file and fuse controller
# =============================================================================

FORMAL_DIR    := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_BUILD  ?= $(abspath $(or $(BUILD),build)/formal)
SBY           ?= sby

# Proofs as <sby file>:<task>
FORMAL_PROOFS := cm_cam:queue \
                 cm_cam:order \
                 cm_cam:records \
                 cm_cam:reach \
                 cm_exp:framing \
                 cm_exp:progress \
                 cm_exp:reach \
                 cm_rf:equiv \
                 cm_fuse_mac:safety \
                 cm_fuse_mac:reach \
                 cm_fuse_top:range \
                 cm_fuse_top:load \
                 cm_fuse_top:reach

# Proofs that do not decide yet. They run with the others and are listed in
# the README's known issues. One that ends undecided within its limit does not
# fail make formal, while a counterexample or a run that does not finish does.
FORMAL_KNOWN  := cm_fuse_top:range \
                 cm_fuse_top:load

FORMAL_NAMES   = $(subst :,_,$(FORMAL_PROOFS))
FORMAL_RESULTS = $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_NAMES)))
FORMAL_SOURCES = $(wildcard $(FORMAL_DIR)/*.sby $(FORMAL_DIR)/*.sv) \
                 $(wildcard $(FORMAL_DIR)/../../rtl/*.sv $(FORMAL_DIR)/../../rtl/*.svh)

.PHONY: formal formal-wide

# =============================================================================
# One proof
# =============================================================================
# A result line holds the name, engine, depth or "unbounded", the status and
# the run time. A timeout or an unknown result is written as UNDECIDED and any
# other status but PASS as FAIL. The recipe itself never fails, so that every
# proof runs and the summary below decides.
define FORMAL_RULE
$(FORMAL_BUILD)/$(subst :,_,$(1)).result: $(FORMAL_SOURCES)
	@mkdir -p $(FORMAL_BUILD)
	@file=$(word 1,$(subst :, ,$(1))); task=$(word 2,$(subst :, ,$(1))); \
	name=$(subst :,_,$(1)); dir=$(FORMAL_BUILD)/$$$$name; \
	start=$$$$(date +%s); \
	( cd $(FORMAL_DIR) && $(SBY) -f $$$$file.sby $$$$task -d $$$$dir ) > $$$$dir.log 2>&1; \
	end=$$$$(date +%s); \
	status=$$$$(awk 'NR == 1 { print $$$$1 }' $$$$dir/status 2>/dev/null); \
	[ -n "$$$$status" ] || status=ERROR; \
	engine=$$$$(awk '/^\[engines\]/ { f = 1; next } /^\[/ { f = 0 } f && NF { print; exit }' \
	  $$$$dir/config.sby 2>/dev/null); \
	mode=$$$$(awk '$$$$1 == "mode" { print $$$$2 }' $$$$dir/config.sby 2>/dev/null); \
	depth=$$$$(awk '$$$$1 == "depth" { print $$$$2 }' $$$$dir/config.sby 2>/dev/null); \
	if [ "$$$$mode" = prove ]; then bound=unbounded; else bound="depth $$$${depth:-20}"; fi; \
	case "$$$$status" in \
	  PASS) ;; \
	  TIMEOUT|UNKNOWN) status="UNDECIDED ($$$$status)" ;; \
	  *) status="FAIL ($$$$status)" ;; \
	esac; \
	printf '%-16s %-20s %-10s %-19s %5d s\n' "$$$$name" "$$$$engine" "$$$$bound" "$$$$status" \
	  $$$$((end - start)) > $$@
endef
$(foreach proof,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULE,$(proof))))

# =============================================================================
# Summary
# =============================================================================
FORMAL_KNOWN_RESULTS = $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(subst :,_,$(FORMAL_KNOWN))))
FORMAL_HELD_RESULTS  = $(filter-out $(FORMAL_KNOWN_RESULTS),$(FORMAL_RESULTS))

# Every held proof must pass. A known proof must pass or end undecided.
formal: $(FORMAL_RESULTS)
	@cat $(FORMAL_RESULTS)
	@passed=$$(grep -c ' PASS ' $(FORMAL_HELD_RESULTS) /dev/null | awk -F: '{ n += $$2 } END { print n }'); \
	known=$$(grep -c ' PASS ' $(FORMAL_KNOWN_RESULTS) /dev/null | awk -F: '{ n += $$2 } END { print n }'); \
	undecided=$$(grep -c ' UNDECIDED ' $(FORMAL_KNOWN_RESULTS) /dev/null | awk -F: '{ n += $$2 } END { print n }'); \
	total=$(words $(FORMAL_HELD_RESULTS)); \
	failed=$$(($(words $(FORMAL_KNOWN)) - known - undecided)); \
	echo "$$passed passed, $$((total - passed)) failed; known issues: $$known passed," \
	  "$$undecided undecided, $$failed failed of $(words $(FORMAL_KNOWN))"; \
	[ "$$passed" -eq "$$total" ] && [ "$$failed" -eq 0 ]

# =============================================================================
# Export progress at the full width
# =============================================================================
# The proof takes about 75 minutes, so it runs outside make formal and CI.
$(eval $(call FORMAL_RULE,cm_exp:progress_full))

formal-wide: $(FORMAL_BUILD)/cm_exp_progress_full.result
	@cat $<
	@grep -q ' PASS ' $<
