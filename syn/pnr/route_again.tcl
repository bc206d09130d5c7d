# FURTHER ROUTER CALLS
# The router stops once its count of violations no longer falls, which leaves a few in the
# densest part of the flipping core. A further call starts from the wires already laid and
# can clear them, so the route is called again while violations remain and the count falls.
proc route_violations {report} {
  set count 0
  set file [open $report r]
  while {[gets $file line] >= 0} {
    if {[string match "violation type:*" [string trim $line]]} {
      incr count
    }
  }
  close $file
  return $count
}

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set left [route_violations $drc_report]
set calls 1
set max_calls 4
while {$left > 0 && $calls < $max_calls} {
  incr calls
  puts "Router call $calls of at most $max_calls, from $left violations"
  detailed_route {*}$::all_args
  set before $left
  set left [route_violations $drc_report]
  if {$left >= $before} {
    break
  }
}
puts "Router calls: $calls, violations left: $left"
