# Macro rows along the bottom and top of the core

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

# Leave this much between a row of stacks and the core edge, and between a row's stacks and
# the first standard cells
set edge_gap 1.2
set halo 2.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_w [expr {[$core dx] / double($dbu)}]
set core_h [expr {[$core dy] / double($dbu)}]

# Collect the macros in name order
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

# Group the macros by RAM, named by the instance path above its macro array, in column order.
# Brackets in the names may be escaped.
set rams [dict create]
foreach inst $macros {
  set name [$inst getName]
  set ram [regsub {\.g_macro\..*$} $name {}]
  if {![regexp {g_column\\?\[([0-9]+)\\?\]\.u_macro$} $name -> column]} {
    set column 0
  }
  dict lappend rams $ram [list $column $inst]
}
dict for {ram members} $rams {
  dict set rams $ram [lmap member [lsort -integer -index 0 $members] {lindex $member 1}]
}

# Make the stacks as tall as the largest count that divides every RAM, so that no stack
# holds parts of two RAMs, and no taller than a third of the core
proc common_divisor {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}
set per_column 0
dict for {ram members} $rams {
  set per_column [common_divisor $per_column [llength $members]]
}
set third [expr {max(1, int(($core_h / 3.0 + $stack_gap) / ($height + $stack_gap)))}]
if {$per_column > $third} {
  set per_column $third
}
set stack_h [expr {$per_column * $height + ($per_column - 1) * $stack_gap}]

# Order the RAMs with the two parity tables of each sub-table next to each other, so that
# their read buses meet at the parity select
proc table_order {ram} {
  set parity 0
  regexp {\.g_parity\\?\[([01])\\?\]} $ram -> parity
  return "[regsub {\.g_parity\\?\[[01]\\?\]} $ram {}] $parity"
}
set tables {}
set others {}
foreach ram [lsort -command {apply {{a b} {string compare [table_order $a] [table_order $b]}}} \
               [dict keys $rams]] {
  if {[regexp {\.g_parity\\?\[} $ram]} {
    lappend tables $ram
  } else {
    lappend others $ram
  }
}

# Give each of two rows half of the tables and half of the other RAMs. The first row runs
# along the bottom of the core and the second along the top, so that every channel between
# two pairs opens onto the free middle of the core and no bus crosses a macro.
set table_half [expr {([llength $tables] + 1) / 2}]
set other_half [expr {([llength $others] + 1) / 2}]
set row_rams [list \
  [concat [lrange $tables 0 [expr {$table_half - 1}]] [lrange $others 0 [expr {$other_half - 1}]]] \
  [concat [lrange $tables $table_half end] [lrange $others $other_half end]]]

# Fill the columns of each row, to an even count, and pair them back to back, pins facing out
set row_columns {}
foreach rams_of_row $row_rams {
  set row_macros {}
  foreach ram $rams_of_row {
    lappend row_macros {*}[dict get $rams $ram]
  }
  set column_macros {}
  for {set first 0} {$first < [llength $row_macros]} {incr first $per_column} {
    lappend column_macros [lrange $row_macros $first [expr {$first + $per_column - 1}]]
  }
  if {[llength $column_macros] % 2 != 0} {
    lappend column_macros {}
  }
  lappend row_columns $column_macros
}

# Put the stacks on the 0.048 um grid, so every pin sits on an M4 track
set bottom_y [expr {ceil(($core_y + $edge_gap) / $track_pitch) * $track_pitch}]
set top_y [expr {floor(($core_y + $core_h - $edge_gap - $stack_h) / $track_pitch) * $track_pitch}]

# Remove the placement rows of the bands that the macro rows take, so that no standard cell
# or tap lands in the channels between pairs. The channels then only carry wires from the
# pins straight into the middle of the core, and no net between two channels crosses a pair.
set band_h [expr {$stack_h + $edge_gap + $halo}]
set band_low_top [expr {round(($core_y + $band_h) * $dbu)}]
set band_high_bottom [expr {round(($core_y + $core_h - $band_h) * $dbu)}]
set removed 0
foreach row [$block getRows] {
  set box [$row getBBox]
  if {[$box yMin] < $band_low_top || [$box yMax] > $band_high_bottom} {
    odb::dbRow_destroy $row
    incr removed
  }
}
puts "macro_place: removed $removed rows under the macro rows"

set columns [expr {[llength [lindex $row_columns 0]] + [llength [lindex $row_columns 1]]}]
puts "macro_place: $count macros in $columns columns of up to $per_column, in two rows"
foreach column_macros $row_columns y_base [list $bottom_y $top_y] {
  set row_pairs [expr {[llength $column_macros] / 2}]
  for {set pair 0} {$pair < $row_pairs} {incr pair} {
    # Snap the left pin edge into the gap between straps
    set centre [expr {$core_x + $core_w * ($pair + 0.5) / $row_pairs}]
    set steps [expr {round(($centre - $width - $core_x - $strap_offset - $pin_edge_offset) / $strap_pitch)}]
    set left_x [expr {$core_x + $strap_offset + $pin_edge_offset + $steps * $strap_pitch}]
    set left_x [expr {round(($left_x - $pin_track_phase) / $track_pitch) * $track_pitch + $pin_track_phase}]

    # Move the mirrored column right until its pins fall between tracks too
    set right_pin [expr {$left_x + 2 * $width + $back_gap - $pin_width}]
    set shift [expr {$pin_track_phase - $right_pin}]
    set shift [expr {$shift - floor($shift / $track_pitch) * $track_pitch}]
    set right_x [expr {$left_x + $width + $back_gap + $shift}]

    foreach {side orient x} [list 0 R0 $left_x 1 MY $right_x] {
      set row 0
      foreach inst [lindex $column_macros [expr {2 * $pair + $side}]] {
        set y [expr {$y_base + $row * ($height + $stack_gap)}]
        set location [list [format %.3f $x] [format %.3f $y]]
        place_macro -macro_name [$inst getName] -location $location -orientation $orient -exact
        $inst setPlacementStatus LOCKED
        incr row
      }
    }
  }
}
