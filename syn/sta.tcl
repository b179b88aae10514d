# =============================================================================
# sta.tcl : OpenSTA setup report of the synthesized netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
set out_dir   $::env(SYN_DIR)
set wire_load $::env(WIRE_LOAD)
set kit       $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

read_liberty $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}

read_verilog $out_dir/fj_cpr_top.v
link_design fj_cpr_top
read_sdc syn/constraints.sdc

# The reset net is not buffered before placement, so only data pins are timed
set_false_path -from [get_ports i_rst_n]

# No placement yet, so nets are estimated from the library wire load table
set_wire_load_mode top
set_wire_load_model -name $wire_load

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------
# Flops carry generated names after mapping, so a flop is named by the
# register net on its Q pin. Macros keep their instance names.
proc instance_of {pin_name} {
  return [string range $pin_name 0 [expr {[string last / $pin_name] - 1}]]
}

proc point_name {pin_name} {
  if {[string first / $pin_name] < 0} {
    return $pin_name
  }
  set inst [instance_of $pin_name]
  set q_pin [get_pins -quiet $inst/Q]
  if {[llength $q_pin] == 1} {
    set net [get_nets -quiet -of_objects $q_pin]
    if {[llength $net] == 1} {
      return [get_full_name $net]
    }
  }
  return $inst
}

# Units are the kept levels of hierarchy in the instance path
proc unit_of {inst depth} {
  set parts [lrange [split $inst /] 0 end-1]
  if {[llength $parts] == 0} {
    return top
  }
  return [join [lrange $parts 0 [expr {$depth - 1}]] /]
}

# Path pins run from the endpoint back to the clock source
proc data_pins {path_end} {
  set names {}
  foreach pin [[$path_end path] pins] {
    lappend names [get_full_name $pin]
  }
  if {[lindex $names end] eq "i_clk"} {
    set names [lrange $names 0 end-1]
  }
  return $names
}

proc path_row {path_end} {
  set names [data_pins $path_end]
  set cells {}
  foreach name $names {
    set inst [instance_of $name]
    if {$inst ne "" && [lsearch -exact $cells $inst] < 0} {
      lappend cells $inst
    }
  }
  set start_pin [lindex $names end]
  set end_pin   [lindex $names 0]
  set depth [expr {[llength $cells] - ([instance_of $start_pin] ne "") - \
    ([instance_of $end_pin] ne "")}]
  return [list [point_name $start_pin] [point_name $end_pin] [$path_end slack] \
    [$path_end data_arrival_time] $depth [instance_of $end_pin]]
}

proc ns {seconds} {
  return [format %.3f [expr {$seconds * 1e9}]]
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set summary [open $out_dir/sta_summary.txt w]
puts $summary "wire load    $wire_load"
puts $summary "wns_ns       [ns [sta::worst_slack_cmd max]]"
puts $summary "tns_ns       [ns [sta::total_negative_slack_cmd max]]"

# -----------------------------------------------------------------------------
# Worst endpoints
# -----------------------------------------------------------------------------
# One path per endpoint, worst first, for every endpoint of the design
set path_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]

set failing 0
set rows    {}
foreach path_end $path_ends {
  set row [path_row $path_end]
  if {[lindex $row 2] < 0} {
    incr failing
  }
  lappend rows $row
}
puts $summary "endpoints    [llength $rows]"
puts $summary "failing      $failing"
close $summary

set worst [open $out_dir/sta_endpoints.txt w]
puts $worst [format "%-4s %9s %9s %5s  %-24s  %-s" rank slack arrival depth unit "start -> end"]
for {set rank 0} {$rank < 20 && $rank < [llength $rows]} {incr rank} {
  lassign [lindex $rows $rank] start end slack arrival depth end_inst
  puts $worst [format "%-4d %9s %9s %5d  %-24s  %s -> %s" [expr {$rank + 1}] [ns $slack] \
    [ns $arrival] $depth [unit_of $end_inst 2] $start $end]
}
close $worst

# -----------------------------------------------------------------------------
# Worst path per unit
# -----------------------------------------------------------------------------
proc unit_table {rows depth file_name} {
  array set worst_row {}
  array set fail_count {}
  array set unit_tns {}
  foreach row $rows {
    set unit [unit_of [lindex $row 5] $depth]
    set slack [lindex $row 2]
    if {![info exists worst_row($unit)]} {
      set worst_row($unit) $row
      set fail_count($unit) 0
      set unit_tns($unit) 0.0
    }
    if {$slack < 0} {
      incr fail_count($unit)
      set unit_tns($unit) [expr {$unit_tns($unit) + $slack}]
    }
  }
  array set ::unit_rows [array get worst_row]
  set order [lsort -command [list apply {{left right} {
    set delta [expr {[lindex $::unit_rows($left) 2] - [lindex $::unit_rows($right) 2]}]
    expr {$delta < 0 ? -1 : ($delta > 0 ? 1 : 0)}
  }}] [array names worst_row]]
  set out [open $file_name w]
  puts $out [format "%-32s %9s %9s %5s %7s %10s  %s" unit slack arrival depth failing tns_ns \
    "start -> end"]
  foreach unit $order {
    lassign $worst_row($unit) start end slack arrival depth end_inst
    puts $out [format "%-32s %9s %9s %5d %7d %10s  %s -> %s" $unit [ns $slack] [ns $arrival] \
      $depth $fail_count($unit) [ns $unit_tns($unit)] $start $end]
  }
  close $out
  array unset ::unit_rows
}

unit_table $rows 1 $out_dir/sta_units.txt
unit_table $rows 2 $out_dir/sta_subunits.txt

# -----------------------------------------------------------------------------
# Full reports of the ten worst paths
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/sta_paths.txt

report_tns
report_wns
