# Macro columns beside the supply straps

# Place pin edges halfway between the vertical M5 supply straps (5.4 um pitch, VSS
# centred 0.3 um into the core, VDD 0.192 um to its right). A strap pair within
# half a micron of a pin edge fences the M4 pins in with its via stacks, and the
# router cannot clear it.
set strap_pitch 5.4
set strap_offset 0.3
set pin_edge_offset 2.3
set stack_gap 1.2
set track_pitch 0.048

# Keep every pin (0.024 um wide) between two M5 tracks, which start 0.012 um from the
# die origin. A track through a pin draws a via inside it that crowds the macro's own
# M4 supply rail, 0.024 um away.
set pin_width 0.024
set pin_track_phase 0.024

# Leave at least this much between the backs of a pair; a sliver narrower than the
# metal spacing between the two macros' obstructions is itself a violation.
set back_gap 0.1

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_w [expr {[$core dx] / double($dbu)}]
set core_h [expr {[$core dy] / double($dbu)}]

# Collect the macros in name order, so each RAM keeps its columns together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
set count [llength $macros]
if {$count == 0} {
  return
}
set master [[lindex $macros 0] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]

# Size the stacks and pair the columns back to back, pins facing out
set per_column [expr {int(($core_h + $stack_gap) / ($height + $stack_gap))}]
set columns [expr {($count + $per_column - 1) / $per_column}]
set per_column [expr {($count + $columns - 1) / $columns}]
set pairs [expr {($columns + 1) / 2}]
set stack_h [expr {$per_column * $height + ($per_column - 1) * $stack_gap}]

# Put the stacks on the 0.048 um grid, so every pin sits on an M4 track
set y_base [expr {$core_y + ($core_h - $stack_h) / 2.0}]
set y_base [expr {round($y_base / $track_pitch) * $track_pitch}]

puts "macro_place: $count macros in $columns columns of up to $per_column"
set index 0
for {set pair 0} {$pair < $pairs} {incr pair} {
  # Snap the left pin edge into the gap between straps
  set centre [expr {$core_x + $core_w * ($pair + 0.5) / $pairs}]
  set steps [expr {round(($centre - $width - $core_x - $strap_offset - $pin_edge_offset) / $strap_pitch)}]
  set left_x [expr {$core_x + $strap_offset + $pin_edge_offset + $steps * $strap_pitch}]
  set left_x [expr {round(($left_x - $pin_track_phase) / $track_pitch) * $track_pitch + $pin_track_phase}]

  # Move the mirrored column right until its pins fall between tracks too
  set right_pin [expr {$left_x + 2 * $width + $back_gap - $pin_width}]
  set shift [expr {$pin_track_phase - $right_pin}]
  set shift [expr {$shift - floor($shift / $track_pitch) * $track_pitch}]
  set right_x [expr {$left_x + $width + $back_gap + $shift}]

  foreach {orient x} [list R0 $left_x MY $right_x] {
    for {set row 0} {$row < $per_column && $index < $count} {incr row} {
      set inst [lindex $macros $index]
      set y [expr {$y_base + $row * ($height + $stack_gap)}]
      set location [list [format %.3f $x] [format %.3f $y]]
      place_macro -macro_name [$inst getName] -location $location -orientation $orient -exact
      $inst setPlacementStatus LOCKED
      incr index
    }
  }
}
