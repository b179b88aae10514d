# =============================================================================
# macro_place.tcl : SRAM macros in columns along the left core edge
# =============================================================================

# The hierarchical macro placer ran for over half an hour on units with a
# handful of macros. Every macro is placed here and fixed instead, so that
# the placer skips them.
set block   [ord::get_db_block]
set dbu     [$block getDbUnitsPerMicron]
set core    [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set step    [expr {10 * $dbu}]
set gap_x   [expr {round(2 * $halo_x * $dbu)}]
set gap_y   [expr {round(2 * $halo_y * $dbu)}]

proc snap_up {value step} {
  return [expr {(($value + $step - 1) / $step) * $step}]
}

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{left right} {
  string compare [$left getName] [$right getName]
}}} $macros]

set x       [snap_up [expr {[$core xMin] + $gap_x / 2}] $step]
set y_start [snap_up [expr {[$core yMin] + $gap_y / 2}] $step]
set y       $y_start
set width   0
foreach inst $macros {
  set master [$inst getMaster]
  if {$y + [$master getHeight] > [$core yMax] - $gap_y / 2 && $y > $y_start} {
    set x     [snap_up [expr {$x + $width + $gap_x}] $step]
    set y     $y_start
    set width 0
  }
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  set width [expr {max($width, [$master getWidth])}]
  set y     [snap_up [expr {$y + [$master getHeight] + $gap_y}] $step]
}
puts "macro_place: [llength $macros] macros in columns from the left core edge"
