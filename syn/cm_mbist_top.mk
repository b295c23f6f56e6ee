# =============================================================================
# cm_mbist_top.mk : OpenROAD flow configuration of every block
# =============================================================================

# CM_BLOCK selects the block: controller, collar, tbus_stage, tbus_stage_req
# or fuse
CM_ROOT  ?= $(abspath $(dir $(DESIGN_CONFIG))..)
CM_BLOCK ?= controller

# =============================================================================
# Flow settings
# =============================================================================
export PLATFORM             = ihp-sg13g2
export SYNTH_HDL_FRONTEND   = slang
export CORNERS              = slow fast
export HOLD_SLACK_MARGIN    = 0.2
export VERILOG_DEFINES      = -D SYNTHESIS
export VERILOG_INCLUDE_DIRS = $(CM_ROOT)/rtl
export SDC_FILE             = $(CM_ROOT)/syn/cm_mbist.sdc

# Without -noabc the generic abc pass runs before mapping, which gave
# slightly less area than -noabc at the same timing.
export SYNTH_ARGS           =

# RTL of a file list, with the behavioural clock gate swapped for the
# synthesis model on the library cell
cm_rtl = $(patsubst %/rtl/cm_clk_gate.sv,%/syn/cm_clk_gate.sv, \
           $(addprefix $(CM_ROOT)/rtl/,$(filter-out +%,$(file <$(CM_ROOT)/rtl/$(1).f))))

# =============================================================================
# Blocks
# =============================================================================
ifeq ($(CM_BLOCK),controller)
  export DESIGN_NAME      = cm_mbist_top
  export VERILOG_FILES    = $(call cm_rtl,cm_mbist_top)

  # Units keep their hierarchy so that cells can be counted per unit, and the
  # wrappers and sub-blocks inside them are flattened into their parents. The
  # front end names every instance's module after its path.
  export SYNTH_KEEP_MODULES = \
    $(foreach unit,regs seq addr tbus cmp bira rep cam exp, \
      cm_mbist_$(unit)$$cm_mbist_top.u_$(unit)) \
    cm_mbist_bkg$$cm_mbist_top.u_bkg_write \
    cm_mbist_hsc$$cm_mbist_top.u_exp.u_hsc

  export CORE_UTILIZATION = 45
  export PLACE_DENSITY    = 0.55
  export FASTROUTE_TCL    = $(CM_ROOT)/syn/cm_fastroute.tcl

else ifeq ($(CM_BLOCK),collar)
  # Sized as the 1024x256 doppler buffer of the chip's memory table. The
  # die is set by its 1,900 pins rather than by its cells.
  export DESIGN_NAME        = cm_mbist_collar
  export VERILOG_FILES      = $(call cm_rtl,cm_mbist_collar) $(CM_ROOT)/rtl/cm_mbist_chip_pkg.sv
  export VERILOG_TOP_PARAMS = MEM_ID 14 CFG cm_mbist_chip_pkg::CHIP_MEM_TABLE[14]
  export DIE_AREA           = 0 0 560 560
  export CORE_AREA          = 40 40 520 520
  export PLACE_DENSITY      = 0.40
  export IO_CONSTRAINTS     = $(CM_ROOT)/syn/cm_collar_pins.tcl

  # The feed-throughs are timed from the clock edge at both ends, which
  # already bounds hold along a chain of collars. A hold margin would pad
  # every return and write-data bit with delay that its setup budget lacks.
  export HOLD_SLACK_MARGIN  = 0

else ifneq ($(filter tbus_stage tbus_stage_req,$(CM_BLOCK)),)
  # tbus_stage is return-only, as the chip places it after collars 7, 15 and
  # 23, and passes the selection and request through as wires.
  # tbus_stage_req registers them as well, which the chip does not use.
  export DESIGN_NAME        = cm_mbist_tbus_stage
  export VERILOG_FILES      = $(call cm_rtl,cm_mbist_tbus_stage)
  export VERILOG_TOP_PARAMS = REQ_STAGE $(if $(filter tbus_stage_req,$(CM_BLOCK)),1,0)
  export DIE_AREA           = 0 0 440 440
  export CORE_AREA          = 40 40 400 400
  export PLACE_DENSITY      = 0.40

  # Hold as for the collar, and a hold buffer on every registered input
  export HOLD_SLACK_MARGIN    = 0
  export PRE_CTS_TCL          = $(CM_ROOT)/syn/cm_hold_buffers.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(CM_ROOT)/syn/cm_hold_buffers.tcl

else ifeq ($(CM_BLOCK),fuse)
  # The repair-fuse controller; the fuse macro stays outside the block
  export DESIGN_NAME      = cm_fuse_top
  export VERILOG_FILES    = $(call cm_rtl,cm_fuse_top)
  export SYNTH_KEEP_MODULES = \
    $(foreach unit,regs ctrl image enc dec mac dist, \
      cm_fuse_$(unit)$$cm_fuse_top.u_$(unit))
  # At 40% utilization, a density of 0.55 and the stock layer adjustment the
  # detailed router met the controller's Metal2 congestion here too, about
  # 15,000 violations after its first pass with Metal4 and Metal5 nearly
  # empty. The layer capacity of the controller and a sparser placement
  # route clean.
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY    = 0.45
  export FASTROUTE_TCL    = $(CM_ROOT)/syn/cm_fastroute.tcl

else
  $(error CM_BLOCK must be controller, collar, tbus_stage, tbus_stage_req or fuse)
endif
