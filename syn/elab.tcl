# =============================================================================
# elab.tcl : Yosys elaboration and structural checks
# =============================================================================

yosys -import

set build  $::env(BUILD_NAME)
set rtl_f  $::env(RTL_F)
set params {}
foreach assignment $::env(PARAMS) {
  lappend params -G $assignment
}

# Elaborate through slang
read_slang -f $rtl_f --top fj_cpr_top {*}$params -D SYNTHESIS
hierarchy -check -top fj_cpr_top
yosys proc

# No latch, no loop, no undriven or multiply driven net
select -assert-none {t:$dlatch} {t:$dlatchsr} {t:$sr}
flatten
check -assert
log "elab $build: clean"
