# Routing capacity over the macros

# Take half of the M5 capacity over every macro and 1 um around it, so that global routing sends
# fewer wires across the macro rows and along their edges. Wires there meet the macros' pins and
# supply straps, where the detailed router can leave end-of-line violations that it does not move.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  set region [list [expr { [$box xMin] / double($dbu) - 1.0 }] [expr { [$box yMin] / double($dbu) - 1.0 }] \
    [expr { [$box xMax] / double($dbu) + 1.0 }] [expr { [$box yMax] / double($dbu) + 1.0 }]]
  set_global_routing_region_adjustment $region -layer M5 -adjustment 0.5
}
