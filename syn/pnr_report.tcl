# =============================================================================
# pnr_report.tcl : slow-corner timing of a placed and repaired unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# A stopped run is reported from the last database it wrote
if {[info exists ::env(PNR_ODB)] && $::env(PNR_ODB) ne ""} {
  set odb $::env(PNR_ODB)
} else {
  set odb 3_6_place_repair_timing.odb
}
if {[file exists $::env(RESULTS_DIR)/3_place.sdc]} {
  load_design $odb 3_place.sdc
} else {
  load_design $odb 2_floorplan.sdc
}
estimate_parasitics -placement

set out_dir $::env(WORK_HOME)

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set path_ends [find_timing_paths -path_delay max -corner slow -group_path_count 100000 \
  -endpoint_path_count 1 -sort_by_slack -slack_max 0]

set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "CORE" || $type eq "BLOCK"} {
    incr cells
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary "unit         $::env(DESIGN_NAME)"
puts $summary "stage        [file rootname $odb]"
puts $summary "cells        $cells"
puts $summary "wns_ns       [format %.3f [sta::worst_slack -max -corner slow]]"
puts $summary "tns_ns       [format %.3f [sta::total_negative_slack -max -corner slow]]"
puts $summary "failing      [llength $path_ends]"
close $summary

# -----------------------------------------------------------------------------
# Failing paths
# -----------------------------------------------------------------------------
report_checks -path_delay max -corner slow -group_path_count 50 -endpoint_path_count 1 \
  -format end > $out_dir/failing.txt
report_checks -path_delay max -corner slow -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/paths.txt
