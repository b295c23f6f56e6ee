# =============================================================================
# synth.mk : synthesis and layout in the OpenROAD flow
# =============================================================================

SYN_BUILD   ?= $(BUILD)/syn
SYN_CONFIG  := $(abspath syn/cm_mbist_top.mk)
SYN_BLOCKS  ?= controller collar fuse
PNR_BLOCKS  ?= collar tbus_stage tbus_stage_req controller fuse
PYTHON      ?= python3

# One flow run of a block; abc hangs with a long TMPDIR
syn_flow = env TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) CM_BLOCK=$(1) \
             WORK_HOME=$(abspath $(SYN_BUILD)/$(1))

syn_reports = $(SYN_BUILD)/$(1)/reports/ihp-sg13g2/$(2)/base

syn_top_controller     := cm_mbist_top
syn_top_collar         := cm_mbist_collar
syn_top_tbus_stage     := cm_mbist_tbus_stage
syn_top_tbus_stage_req := cm_mbist_tbus_stage
syn_top_fuse           := cm_fuse_top

.PHONY: synth pnr syn-flow-home $(addprefix synth-,$(PNR_BLOCKS)) $(addprefix pnr-,$(PNR_BLOCKS))

syn-flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 1; }

# =============================================================================
# Synthesis and slow-corner timing
# =============================================================================
synth: $(addprefix synth-,$(SYN_BLOCKS))

$(addprefix synth-,$(PNR_BLOCKS)): synth-%: syn-flow-home
	$(call syn_flow,$*) synth
	$(call syn_flow,$*) run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=1_4_timing
	$(PYTHON) syn/report_synth.py --block $* --reports $(call syn_reports,$*,$(syn_top_$*))

# =============================================================================
# Place and route
# =============================================================================
pnr: $(addprefix pnr-,$(PNR_BLOCKS))

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%: syn-flow-home
	$(call syn_flow,$*) finish
	$(call syn_flow,$*) run RUN_SCRIPT=$(abspath syn/layout_check.tcl) RUN_LOG_NAME_STEM=6_9_layout_check
	$(PYTHON) syn/report_synth.py --block $* --reports $(call syn_reports,$*,$(syn_top_$*)) \
	  --layout $(SYN_BUILD)/$*/logs/ihp-sg13g2/$(syn_top_$*)/base
