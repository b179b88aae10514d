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
set flops   {t:$_*DFF*}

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

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
read_slang -f $rtl_f --top fj_cpr_top {*}$params -D SYNTHESIS --keep-hierarchy
hierarchy -check -top fj_cpr_top
yosys proc
opt_clean

# Units are the modules instantiated by the top itself
tee -q -o $scratch ls
set fh [open $scratch]
set instances {}
foreach line [lrange [split [string trim [read $fh]] \n] 1 end] {
  set module [string trim $line]
  set path   [lindex [split $module \$] end]
  if {[string first \$ $module] > 0 && [llength [lsearch -all -glob [split $path .] u_*]] == 1} {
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
# An output is a flop when every cell driving it is a flop, an input when
# every cell reading it is a flop through its D pin. Anything else is logic.
set kinds {}
foreach instance [dict keys $instances] {
  set module [dict get $instances $instance]
  design -save whole
  hierarchy -top $module
  flatten
  hierarchy -top $module
  memory -nomap
  opt -fast
  techmap
  opt -fast -purge

  # Cells on the port or on a wire joined to it
  foreach port [dict keys [dict get $net_out $instance]] {
    set wire    [list $module/w:$port %ci1 w:* %i]
    set drivers [selected {*}$wire %ci1 c:* %i]
    set logic   [selected {*}$wire %ci1 c:* %i $flops %d]
    if {[llength $drivers] == 0} {
      set kind none
    } elseif {[llength $logic] == 0} {
      set kind flop
    } else {
      set kind logic
    }
    dict set kinds $instance $port $kind
  }
  foreach port [dict keys [dict get $net_in $instance]] {
    set wire    [list $module/w:$port %co1 w:* %i]
    set readers [selected {*}$wire %co1 c:* %i]
    set data    [selected {*}$wire %co1:+\[D\] c:* %i $flops %i]
    set logic   [selected {*}$wire %co1 c:* %i {*}$wire %co1:+\[D\] c:* %i $flops %i %d]
    if {[llength $readers] == 0} {
      set kind none
    } elseif {[llength $logic] == 0 && [llength $data] > 0} {
      set kind flop
    } else {
      set kind logic
    }
    dict set kinds $instance $port $kind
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
# logic in the top itself is listed with source "top" and counts as logic.
set fh [open $out_dir/crossings.txt w]
puts $fh [format "%-28s %-34s %-34s %s" net source sink covered]
foreach sink [dict keys $instances] {
  foreach in_port [lsort [dict keys [dict get $net_in $sink]]] {
    if {$in_port eq "i_clk"} continue
    set in_kind [dict get $kinds $sink $in_port]
    foreach net [dict get $net_in $sink $in_port] {
      set sources {}
      foreach source [dict keys $instances] {
        dict for {out_port nets} [dict get $net_out $source] {
          if {[lsearch -exact $nets $net] >= 0} {
            lappend sources $source.$out_port [dict get $kinds $source $out_port]
          }
        }
      }
      if {[llength $sources] == 0 && [llength [selected fj_cpr_top/i:$net]] > 0} {
        lappend sources port flop
      } elseif {[llength $sources] == 0} {
        lappend sources top logic
      }
      foreach {source out_kind} $sources {
        set covered [expr {($out_kind eq "flop" || $in_kind eq "flop") ? "yes" : "no"}]
        puts $fh [format "%-28s %-34s %-34s %s" $net $source $sink.$in_port $covered]
      }
    }
  }
}
close $fh
file delete $scratch
