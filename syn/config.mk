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

FJ_SOURCES            := $(addprefix $(FJ_ROOT)/,$(shell cat $(FJ_RTL_F)))

# Reduced node cache. FJ_LEAF_FRAMES and FJ_INT_FRAMES replace the frame
# counts of the package in a copy written below WORK_HOME, for a unit that
# does not finish synthesis at its full size.
FJ_LEAF_FRAMES        ?=
FJ_INT_FRAMES         ?=
ifneq ($(FJ_LEAF_FRAMES)$(FJ_INT_FRAMES),)
FJ_PKG                := $(FJ_ROOT)/rtl/common/fj_cpr_pkg.sv
FJ_PKG_COPY           := $(WORK_HOME)/fj_cpr_pkg.sv
FJ_PKG_EDIT           := $(if $(FJ_LEAF_FRAMES),-e 's/(LEAF_FRAMES +=) [0-9]+;/\1 $(FJ_LEAF_FRAMES);/') \
                         $(if $(FJ_INT_FRAMES),-e 's/(INT_FRAMES +=) [0-9]+;/\1 $(FJ_INT_FRAMES);/')
$(shell mkdir -p $(WORK_HOME) && sed -E $(FJ_PKG_EDIT) $(FJ_PKG) > $(FJ_PKG_COPY))
FJ_SOURCES            := $(patsubst $(FJ_PKG),$(FJ_PKG_COPY),$(FJ_SOURCES))
endif

export VERILOG_FILES  := $(FJ_SOURCES) \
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

# FJ_SYNTH_HIER=1 keeps the module hierarchy through ABC, so that each module
# is mapped on its own. It is the default for fj_trie, whose flat netlist
# spent 26 minutes in dch alone, against 4 minutes of ABC for all of its
# modules one by one.
FJ_SYNTH_HIER            ?= $(if $(filter fj_trie,$(FJ_UNIT)),1,0)
export SYNTH_HIERARCHICAL = $(FJ_SYNTH_HIER)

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
# Repair after clock tree synthesis and global route works on both corners,
# with the hold margin below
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

# Timing is not repaired on the unplaced netlist, and placement is not timing
# driven, as both take hours on the larger units
export REMOVE_ABC_BUFFERS = 1
export GPL_TIMING_DRIVEN  = 0

# The stage metrics include a power report on the unbuffered netlist, which
# runs for over an hour on the larger units. pnr_report.tcl gives the figures.
export SKIP_REPORT_METRICS = 1
