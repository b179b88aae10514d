# =============================================================================
# config.mk : OpenROAD flow setup for one unit on IHP SG13G2
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# FJ_ROOT and FJ_UNIT are set by the pnr target in Makefile.synth. FJ_RTL_F
# may name another file list, with paths relative to FJ_ROOT.
export DESIGN_NAME     = $(FJ_UNIT)
export DESIGN_NICKNAME = fj_cpr_$(FJ_UNIT)
export PLATFORM        = ihp-sg13g2
FJ_RTL_F              ?= $(FJ_ROOT)/rtl/fj_cpr.f

export VERILOG_FILES := $(addprefix $(FJ_ROOT)/,$(shell cat $(FJ_RTL_F))) \
                        $(FJ_ROOT)/syn/fj_ram_macro_sp.sv \
                        $(FJ_ROOT)/syn/fj_ram_macro_1r1w.sv
export VERILOG_DEFINES = -D FJ_SRAM_MACRO
export SDC_FILE        = $(FJ_ROOT)/syn/constraints.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
# FSM extraction is off because it unrolls wide counters. ABC maps for area,
# as its delay script runs for hours on fj_trie, and timing is repaired
# after placement instead.
export SYNTH_ARGS         = -noabc -nofsm
export ABC_AREA           = 1

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
# Only the macros that the tiling wrappers can instantiate are loaded
SRAM_KIT   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_NAMES := $(sort $(shell grep -ho 'RM_IHPSG13_[A-Za-z0-9_]*' $(FJ_ROOT)/syn/fj_ram_macro_*.sv))

export ADDITIONAL_LEFS      := $(foreach m,$(SRAM_NAMES),$(SRAM_KIT)/lef/$(m).lef)
export ADDITIONAL_GDS       := $(foreach m,$(SRAM_NAMES),$(SRAM_KIT)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS := $(foreach m,$(SRAM_NAMES),$(SRAM_KIT)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  := $(foreach m,$(SRAM_NAMES),$(SRAM_KIT)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS := $(foreach m,$(SRAM_NAMES),$(SRAM_KIT)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS      := $(ADDITIONAL_TYP_LIBS)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Setup is reported at the slow corner. The hold margin takes effect from
# clock tree synthesis on, which the pnr target does not reach.
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 35
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 20
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 20 20
export MACRO_PLACEMENT_TCL = $(FJ_ROOT)/syn/macro_place.tcl
export PDN_TCL            = $(FJ_ROOT)/syn/pdn.tcl

# Timing is repaired after global placement only. Repair on the unplaced
# netlist and timing-driven placement take hours on the larger units.
export REMOVE_ABC_BUFFERS = 1
export GPL_TIMING_DRIVEN  = 0

# The stage metrics include a power report on the unbuffered netlist, which
# runs for over an hour on the larger units. pnr_report.tcl gives the figures.
export SKIP_REPORT_METRICS = 1
