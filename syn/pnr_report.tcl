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

# -----------------------------------------------------------------------------
# Failing endpoints by start and end register
# -----------------------------------------------------------------------------
# Bit and entry indices are dropped, so that a bus counts as one group
proc register_of {pin_name} {
  set inst [string range $pin_name 0 [expr {[string last / $pin_name] - 1}]]
  if {$inst eq ""} {
    set inst $pin_name
  }
  regsub -all {\$_[A-Z0-9_]+$} $inst {} inst
  regsub -all {\\?\[[0-9]+\\?\]} $inst {} inst
  return $inst
}

# The paths are searched again, as report_checks frees the earlier ones
set path_ends [find_timing_paths -path_delay max -corner slow -group_path_count 100000 \
  -endpoint_path_count 1 -sort_by_slack -slack_max 0]
set groups    [dict create]
set rows      [open $out_dir/failing_start.txt w]
foreach path_end $path_ends {
  set pins {}
  foreach pin [[$path_end path] pins] {
    lappend pins [get_full_name $pin]
  }
  if {[lindex $pins end] eq "i_clk"} {
    set pins [lrange $pins 0 end-1]
  }
  set slack [expr {[$path_end slack] * 1e9}]
  puts $rows [format "%9.3f  %s -> %s" $slack [lindex $pins end] [lindex $pins 0]]
  set key "[register_of [lindex $pins end]] -> [register_of [lindex $pins 0]]"
  if {[dict exists $groups $key]} {
    lassign [dict get $groups $key] count worst
    dict set groups $key [list [expr {$count + 1}] [expr {min($worst, $slack)}]]
  } else {
    dict set groups $key [list 1 $slack]
  }
}
close $rows

set table [open $out_dir/failing_groups.txt w]
foreach key [lsort -command [list apply {{groups left right} {
  expr {[lindex [dict get $groups $left] 1] < [lindex [dict get $groups $right] 1] ? -1 : 1}
}} $groups] [dict keys $groups]] {
  lassign [dict get $groups $key] count worst
  puts $table [format "%9.3f %6d  %s" $worst $count $key]
}
close $table
