# =============================================================================
# pnr_report.tcl : timing and route figures of a laid-out unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# A stopped run is reported from the last database it wrote
if {[info exists ::env(PNR_ODB)] && $::env(PNR_ODB) ne ""} {
  set odb $::env(PNR_ODB)
} else {
  set odb 5_route.odb
}
set stage [string index $odb 0]

# The constraints of the latest stage not past the database
foreach sdc {5_route.sdc 5_1_grt.sdc 4_cts.sdc 3_place.sdc 2_floorplan.sdc} {
  if {[string index $sdc 0] <= $stage && [file exists $::env(RESULTS_DIR)/$sdc]} {
    break
  }
}
load_design $odb $sdc

# Parasitics from extraction once detailed routing has run, from placement
# before. The clock is ideal before clock tree synthesis.
set routed [expr {$stage == 5 && ![string match 5_1_* $odb]}]
if {$stage >= 4} {
  set_propagated_clock [all_clocks]
}
if {$routed} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
} else {
  estimate_parasitics -placement
}

set out_dir $::env(WORK_HOME)

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
proc failing_count {delay corner} {
  llength [find_timing_paths -path_delay $delay -corner $corner -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0]
}

set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "CORE" || $type eq "BLOCK"} {
    incr cells
  }
}

# Signal nets that carry wires, supply nets excluded
set routed_nets 0
foreach net [$block getNets] {
  if {![$net isSpecial] && [$net getWire] ne "NULL"} {
    incr routed_nets
  }
}

# Violations left by the detailed router, one entry per violation
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {!$routed} {
  set drc not_run
} elseif {[file exists $drc_file]} {
  set fh [open $drc_file]
  set drc [regexp -all -line {^\s*violation type:} [read $fh]]
  close $fh
} else {
  set drc 0
}

set summary [open $out_dir/summary.txt w]
puts $summary "unit             $::env(DESIGN_NAME)"
puts $summary "stage            [file rootname $odb]"
puts $summary "cells            $cells"
puts $summary "routed_nets      [expr {$routed ? $routed_nets : {not_run}}]"
puts $summary "drc              $drc"
foreach corner {slow fast} {
  puts $summary "setup_wns_$corner   [format %.3f [sta::worst_slack -max -corner $corner]]"
  puts $summary "setup_tns_$corner   [format %.3f [sta::total_negative_slack -max -corner $corner]]"
  puts $summary "setup_fail_$corner  [failing_count max $corner]"
}
foreach corner {fast slow} {
  puts $summary "hold_wns_$corner    [format %.3f [sta::worst_slack -min -corner $corner]]"
  puts $summary "hold_tns_$corner    [format %.3f [sta::total_negative_slack -min -corner $corner]]"
  puts $summary "hold_fail_$corner   [failing_count min $corner]"
}
close $summary

# -----------------------------------------------------------------------------
# Failing paths
# -----------------------------------------------------------------------------
report_checks -path_delay max -corner slow -group_path_count 50 -endpoint_path_count 1 \
  -format end > $out_dir/failing.txt
report_checks -path_delay max -corner slow -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/paths.txt
report_checks -path_delay min -corner fast -group_path_count 50 -endpoint_path_count 1 \
  -format end > $out_dir/hold.txt
report_checks -path_delay min -corner fast -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/hold_paths.txt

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
  # The clock source and tree buffers are not the start register
  while {[llength $pins] > 1 && [regexp {^(i_clk|clkbuf_|clkload)} [lindex $pins end]]} {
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
