# Layout sign-off checks

set summary_file $::env(REPORTS_DIR)/signoff.txt
set paths_file $::env(REPORTS_DIR)/signoff_paths.txt
set drc_file $::env(REPORTS_DIR)/6_final_drc.rpt
set failures {}
set summary {}

file delete -force $paths_file

# Count signal nets that have several pins and no wire
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
lappend summary [format "%-24s %d" "routed nets" $routed]
lappend summary [format "%-24s %d" "unrouted nets" $unrouted]
if {$unrouted != 0} {
  lappend failures "$unrouted unrouted nets"
}

# Check the final layout against the routing rules
puts "signoff: checking design rules"
drt::check_drc -output_file $drc_file
set violations 0
set channel [open $drc_file r]
foreach line [split [read $channel] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr violations
  }
}
close $channel
lappend summary [format "%-24s %d" "DRC violations" $violations]
if {$violations != 0} {
  lappend failures "$violations DRC violations"
}

# Worst setup and hold slack at each corner, in ns
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set slack [expr {[worst_slack -$delay -corner $corner] / 1000.0}]
    lappend summary [format "%-24s %.3f ns" "$side slack $corner" $slack]
    if {$slack < 0} {
      lappend failures "$side slack $corner [format %.3f $slack] ns"
      report_checks -path_delay $delay -corner $corner -group_path_count 20 \
        -format full_clock_expanded -digits 1 >> $paths_file
    }
  }
}

# Write the summary and the result
if {[llength $failures] == 0} {
  lappend summary "result: pass"
} else {
  lappend summary "result: fail ([join $failures {, }])"
}
set channel [open $summary_file w]
puts $channel [join $summary "\n"]
close $channel
puts "signoff: [join $summary "\nsignoff: "]"
