# Further detailed routing

# Count the violations that the last detailed routing call wrote to its report
proc route_violations { report } {
  if { ![file exists $report] } {
    return 0
  }
  set channel [open $report r]
  set count [regexp -all -line {^violation type:} [read $channel]]
  close $channel
  return $count
}

# Route again from the wires left by the last call while violations remain. Violations next to the
# table macros can outlast the rounds of one call, and a further call goes on from them.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
for { set call 2 } { $call <= 3 } { incr call } {
  set left [route_violations $drc_report]
  if { $left == 0 } {
    break
  }
  puts "route_again: $left violations left, detailed routing call $call"
  detailed_route {*}$::all_args
}
