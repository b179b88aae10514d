# =============================================================================
# sta.tcl : OpenSTA setup and hold report of the synthesized netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
set out_dir   $::env(SYN_DIR)
set wire_load $::env(WIRE_LOAD)
set kit       $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

define_corners slow fast
read_liberty -corner slow $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $kit/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach lib [lsort [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]] {
  read_liberty -corner slow $lib
}
foreach lib [lsort [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_fast_1p32V_m55C.lib]] {
  read_liberty -corner fast $lib
}

read_verilog $out_dir/fj_cpr_top.v
link_design fj_cpr_top
read_sdc syn/constraints.sdc

# No placement yet, so nets are estimated from the library wire load table
set_wire_load_mode top
set_wire_load_model -name $wire_load

# -----------------------------------------------------------------------------
# Reset tree
# -----------------------------------------------------------------------------
# i_rst_n is timed as data, but before placement it is one net with thousands
# of loads and no buffers, whose wire load figure means nothing. The SDC gives
# the port no driving cell here, its nets carry no wire load, and its arrival
# is delayed by an estimated tree of fanout 8 at 0.30 ns per stage, the order
# of sg13g2_buf_8 at that load at the slow corner. The minimum delay stays at
# the port budget, which is the pessimistic side for hold.
set reset_port   [get_ports i_rst_n]
set reset_net    [get_nets i_rst_n]
set reset_pins   {}
set iter [$reset_net connected_pin_iterator]
while {[$iter has_next]} {
  set pin [$iter next]
  if {[$pin is_leaf]} {
    lappend reset_pins $pin
  }
}
$iter finish
set reset_loads  [llength $reset_pins]
set reset_stages [expr {$reset_loads > 1 ? int(ceil(log($reset_loads) / log(8))) : 0}]
set reset_tree   [expr {0.30 * $reset_stages}]
set reset_max    [expr {0.30 * [get_property [get_clocks i_clk] period] + $reset_tree}]

set_input_transition 0.20 $reset_port
set_load 0 $reset_net
if {$reset_loads > 0} {
  set_load 0 [get_nets -of_objects $reset_pins]
}
set_input_delay -max $reset_max -clock i_clk $reset_port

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
puts $summary "wire load       $wire_load"
puts $summary "reset loads     $reset_loads"
puts $summary "reset tree ns   [format %.2f $reset_tree]"
foreach corner {slow fast} {
  puts $summary "setup_wns_$corner  [format %.3f [sta::worst_slack -max -corner $corner]]"
  puts $summary "setup_tns_$corner  [format %.3f [sta::total_negative_slack -max -corner $corner]]"
}
foreach corner {fast slow} {
  puts $summary "hold_wns_$corner   [format %.3f [sta::worst_slack -min -corner $corner]]"
  puts $summary "hold_tns_$corner   [format %.3f [sta::total_negative_slack -min -corner $corner]]"
}

# -----------------------------------------------------------------------------
# Worst endpoints
# -----------------------------------------------------------------------------
# One path per endpoint, worst first, for every endpoint of the design
set path_ends [find_timing_paths -path_delay max -corner slow -group_path_count 1000000 \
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
puts $summary "endpoints       [llength $rows]"
puts $summary "setup_fail_slow $failing"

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
# Hold at the fast corner
# -----------------------------------------------------------------------------
set hold_rows {}
set hold_failing 0
foreach path_end [find_timing_paths -path_delay min -corner fast -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack -slack_max 0] {
  lappend hold_rows [path_row $path_end]
  incr hold_failing
}
puts $summary "hold_fail_fast  $hold_failing"
close $summary
unit_table $hold_rows 2 $out_dir/sta_hold_units.txt

# -----------------------------------------------------------------------------
# Full reports of the ten worst paths
# -----------------------------------------------------------------------------
report_checks -path_delay max -corner slow -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/sta_paths.txt
report_checks -path_delay min -corner fast -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/sta_hold_paths.txt
report_checks -path_delay max -corner slow -from $reset_port -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/sta_reset_path.txt

report_tns
report_wns
