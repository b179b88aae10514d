# =============================================================================
# ports.tcl : unit ports that meet a flop without logic
# =============================================================================

yosys -import

set rtl_f   $::env(RTL_F)
set out_dir $::env(PORTS_DIR)
set params  {}
foreach assignment $::env(PARAMS) {
  lappend params -G $assignment
}
set scratch $out_dir/select.txt

# Objects of a selection, names only
proc selected {args} {
  global scratch
  tee -q -o $scratch select -list {*}$args
  set fh [open $scratch]
  set names {}
  foreach line [split [string trim [read $fh]] \n] {
    if {$line ne ""} {
      lappend names [lindex [split $line /] end]
    }
  }
  close $fh
  return $names
}

# Longest path of a selection in RTL cells, flops excluded. Every output
# wire of a selected cell is added, because ltp stops with an exception when
# a selected cell drives a wire outside the selection. Such a wire ends a
# path at the same cell as the cone does, so the depth is unchanged.
proc depth {args} {
  global scratch
  tee -q -o $scratch ltp -noff {*}$args %co1 w:* %i {*}$args %u
  set fh [open $scratch]
  set text [read $fh]
  close $fh
  if {[regexp {length=([0-9]+)} $text -> length]} {
    return $length
  }
  return 0
}

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
read_slang -f $rtl_f --top fj_cpr_top {*}$params -D SYNTHESIS --keep-hierarchy
hierarchy -check -top fj_cpr_top

# The cluster modules hold only the wiring and glue logic between units, so
# they are flattened into the top and every unit is then a cell of the top
set clusters {u_undo u_control u_write u_mram u_redo u_redo_mram}
setattr -mod -set keep_hierarchy 1 *
setattr -mod -unset keep_hierarchy fj_cpr_undo$* fj_cpr_ctl$* fj_cpr_write$* fj_cpr_mram$* \
  fj_cpr_redo$* fj_cpr_redo_mram$*
flatten
setattr -mod -unset keep_hierarchy *
hierarchy -top fj_cpr_top
yosys proc
opt_clean

# Units are the modules instantiated by the top or by its clusters
tee -q -o $scratch ls
set fh [open $scratch]
set instances {}
foreach line [lrange [split [string trim [read $fh]] \n] 1 end] {
  set module [string trim $line]
  set path   [lindex [split $module \$] end]
  set units  [lsearch -all -inline -glob [split $path .] u_*]
  foreach cluster $clusters {
    set units [lsearch -all -inline -not -exact $units $cluster]
  }
  if {[string first \$ $module] > 0 && [llength $units] == 1} {
    dict set instances [string range $path [string length fj_cpr_top.] end] \
      [string map {[ \\[ ] \\]} $module]
  }
}
close $fh

# -----------------------------------------------------------------------------
# Nets between units
# -----------------------------------------------------------------------------
# Top-level wires on each unit port, by instance and port
dict for {instance module} $instances {
  set cell fj_cpr_top/c:$instance
  foreach port [selected $module/o:*] {
    dict set net_out $instance $port [selected $cell %co1:+\[$port\] $cell %d]
  }
  foreach port [selected $module/i:*] {
    dict set net_in $instance $port [selected $cell %ci1:+\[$port\] $cell %d]
  }
}

# -----------------------------------------------------------------------------
# Port kinds
# -----------------------------------------------------------------------------
# An output is a flop when no combinational cell lies between it and the
# flops that drive it, an input when none lies between it and the flops it
# feeds. Synchronous resets are merged into the flops, enables are not, so
# an enable counts as logic. Otherwise the port is logic, with the depth of
# its cone in RTL cells.
set kinds {}
foreach instance [dict keys $instances] {
  set module [dict get $instances $instance]
  design -save whole
  hierarchy -top $module
  flatten
  hierarchy -top $module
  memory -nomap
  opt -fast -nodffe -purge

  foreach dir {out in} cone_step {%cie* %coe*} edge_step {%ci1 %co1} {
    set table [expr {$dir eq "out" ? $net_out : $net_in}]
    foreach port [dict keys [dict get $table $instance]] {
      set wire $module/w:$port
      set cone [list $wire $cone_step]
      if {$port eq "i_clk"} {
        set kind clock
      } elseif {[llength [selected {*}$cone w:* %d]] > 0} {
        set kind "logic [depth {*}$cone]"
      } elseif {[llength [selected $wire %a $edge_step w:* %d]] > 0} {
        set kind flop
      } else {
        set kind none
      }
      dict set kinds $instance $port $kind
    }
  }
  design -load whole
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
set fh [open $out_dir/ports.txt w]
puts $fh [format "%-14s %-24s %-4s %s" instance port dir kind]
foreach instance [dict keys $instances] {
  foreach dir {out in} table [list $net_out $net_in] {
    foreach port [lsort [dict keys [dict get $table $instance]]] {
      puts $fh [format "%-14s %-24s %-4s %s" $instance $port $dir \
        [dict get $kinds $instance $port]]
    }
  }
}
close $fh

# A crossing is open when logic drives it and logic reads it. A net from a
# port of the top counts as a flop, as the SoC meets its budget. A net from
# the top itself is listed with source "top" and counts as a flop only when
# a register of the top drives it without logic. Otherwise its kind is the
# depth of the logic of the top, and glue.txt lists the unit outputs, ports
# and registers of the top that feed that logic.
set fh [open $out_dir/crossings.txt w]
puts $fh [format "%-28s %-30s %-9s %-34s %-9s %s" net source kind sink kind covered]
set open_crossings {}
foreach sink [dict keys $instances] {
  foreach in_port [lsort [dict keys [dict get $net_in $sink]]] {
    set in_kind [dict get $kinds $sink $in_port]
    if {$in_kind eq "clock"} continue
    foreach net [dict get $net_in $sink $in_port] {
      set sources {}
      foreach source [dict keys $instances] {
        dict for {out_port nets} [dict get $net_out $source] {
          if {[lsearch -exact $nets $net] >= 0} {
            lappend sources $source $out_port [dict get $kinds $source $out_port]
          }
        }
      }
      if {[llength $sources] == 0 && [llength [selected fj_cpr_top/i:$net]] > 0} {
        lappend sources port $net flop
      } elseif {[llength $sources] == 0} {
        set top_wire fj_cpr_top/w:$net
        if {[llength [selected $top_wire %cie* w:* %d]] == 0 &&
            [llength [selected $top_wire %a %ci1 w:* %d t:\$*dff* %i]] > 0} {
          set top_kind flop
        } else {
          set top_kind "logic [depth $top_wire %cie*]"
        }
        lappend sources top $net $top_kind
      }
      foreach {source out_port out_kind} $sources {
        set open [expr {[lindex $out_kind 0] eq "logic" && [lindex $in_kind 0] eq "logic"}]
        puts $fh [format "%-28s %-30s %-9s %-34s %-9s %s" $net $source.$out_port $out_kind \
          $sink.$in_port $in_kind [expr {$open ? "no" : "yes"}]]
        if {$open} {
          lappend open_crossings [list $net $source $out_port $out_kind $sink $in_port $in_kind]
        }
      }
    }
  }
}
close $fh

# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------
# Each open crossing splits one period between the output delay of its
# source and the input delay of its sink, in proportion to the depth on each
# side but at least a quarter period each, and a port keeps its largest
# delay. Logic of the top adds its depth between the two sides and has no
# floor, as no unit run contains it. A register feeding it starts the path
# at zero. A port of the top, or a unit output that only passes on a signal,
# starts it at the input delay of the top.
set period     10.417
set floor      [expr {$period / 4.0}]
set port_delay [expr {0.30 * $period}]
set budgets    [dict create]

proc keep_budget {module port dir delay} {
  global budgets
  set unit [lindex [split $module \$] 0]
  set key  [list $unit $port $dir]
  if {![dict exists $budgets $key] || [dict get $budgets $key] < $delay} {
    dict set budgets $key $delay
  }
}

# Times at which a path leaves its source and reaches its sink
proc split_path {start source_depth glue_depth sink_depth} {
  global period floor
  set rest  [expr {$period - $start}]
  set total [expr {double(max($source_depth + $glue_depth + $sink_depth, 1))}]
  set leave [expr {$start + $rest * $source_depth / $total}]
  set reach [expr {$start + $rest * ($source_depth + $glue_depth) / $total}]
  set leave [expr {min(max($leave, $floor), $period - $floor)}]
  set reach [expr {min(max($reach, $floor), $period - $floor)}]
  return [list $leave $reach]
}

set glue_fh [open $out_dir/glue.txt w]
puts $glue_fh [format "%-28s %-5s %-44s %-9s %-34s %s" net depth feeder kind sink kind]
foreach crossing $open_crossings {
  lassign $crossing net source out_port out_kind sink in_port in_kind
  set sink_depth [lindex $in_kind 1]

  # Between units
  if {$source ne "top"} {
    lassign [split_path 0.0 [lindex $out_kind 1] 0 $sink_depth] leave reach
    keep_budget [dict get $instances $source] $out_port out [format %.2f [expr {$period - $leave}]]
    keep_budget [dict get $instances $sink] $in_port in [format %.2f $reach]
    continue
  }

  # Through logic of the top
  set glue_depth [lindex $out_kind 1]
  set cone_wires [selected fj_cpr_top/w:$net %cie* w:* %i]
  set feeders {}
  foreach feeder [dict keys $instances] {
    dict for {feeder_port nets} [dict get $net_out $feeder] {
      foreach wire $nets {
        if {[lsearch -exact $cone_wires $wire] >= 0} {
          lappend feeders $feeder.$feeder_port [dict get $kinds $feeder $feeder_port]
          break
        }
      }
    }
  }
  foreach wire [selected fj_cpr_top/w:$net %cie* fj_cpr_top/i:* %i] {
    lappend feeders port.$wire port
  }
  foreach wire [selected fj_cpr_top/w:$net %cie* %ci1 t:\$*dff* %i %co1 w:* %i] {
    lappend feeders top.$wire flop
  }
  if {[llength $feeders] == 0} {
    lappend feeders none none
  }
  foreach {feeder feeder_kind} $feeders {
    puts $glue_fh [format "%-28s %-5s %-44s %-9s %-34s %s" $net $glue_depth $feeder \
      $feeder_kind $sink.$in_port $in_kind]
    set start 0.0
    set source_depth 0
    if {$feeder_kind in {port none}} {
      set start $port_delay
    } elseif {[lindex $feeder_kind 0] eq "logic"} {
      set source_depth [lindex $feeder_kind 1]
    }
    lassign [split_path $start $source_depth $glue_depth $sink_depth] leave reach
    if {$source_depth > 0} {
      set feeder_instance [join [lrange [split $feeder .] 0 end-1] .]
      keep_budget [dict get $instances $feeder_instance] [lindex [split $feeder .] end] out \
        [format %.2f [expr {$period - $leave}]]
    }
    keep_budget [dict get $instances $sink] $in_port in [format %.2f $reach]
  }
}
close $glue_fh

# Budgets by unit, read by constraints.sdc
set fh [open $out_dir/unit_budgets.tcl w]
puts $fh "# [string repeat = 77]"
puts $fh "# unit_budgets.tcl : crossing budgets of the unit ports"
puts $fh "# [string repeat = 77]"
puts $fh ""
puts $fh "# Generated by make ports (syn/ports.tcl) from the full build, do not edit."
puts $fh "# Each row gives a port, its direction and its delay in ns."
puts $fh "set unit_budgets \{"
foreach unit [lsort -unique [lmap key [dict keys $budgets] {lindex $key 0}]] {
  puts $fh "  $unit \{"
  foreach dir {out in} {
    foreach key [lsort [dict keys $budgets]] {
      if {[lindex $key 0] eq $unit && [lindex $key 2] eq $dir} {
        puts $fh [format "    %-24s %-3s %s" [lindex $key 1] $dir [dict get $budgets $key]]
      }
    }
  }
  puts $fh "  \}"
}
puts $fh "\}"
close $fh
file delete $scratch
