# Figures of one routed unit for the layout table, each under its own heading
set report_dir $::env(REPORTS_DIR)
set rpt [file join $report_dir 6_unit.rpt]
set out [open $rpt w]

proc section {out name} {
  puts $out "== $name"
  flush $out
}

# CELLS
# Instances by master type, so that taps, fillers and macros count apart.
set counts [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  dict incr counts [[$inst getMaster] getType]
}
section $out "cells by type"
dict for {type count} $counts {
  puts $out "$type $count"
}

# AREA
set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set core_um2 [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
section $out "core area"
puts $out [format "core_um2 %.1f" $core_um2]
close $out

report_design_area >> $rpt
set out [open $rpt a]

# TIMING
# Setup at the slow corner and hold at the fast one, every violating endpoint listed.
section $out "setup WC worst"
close $out
report_checks -path_delay max -corner WC -format end -group_path_count 1 >> $rpt
set out [open $rpt a]
section $out "setup WC violators"
close $out
report_checks -path_delay max -corner WC -format end -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0 >> $rpt
set out [open $rpt a]
section $out "hold BC worst"
close $out
report_checks -path_delay min -corner BC -format end -group_path_count 1 >> $rpt

# WIRING
set out [open $rpt a]
section $out "wiring"
close $out
set faults [check_wiring]
set out [open $rpt a]
puts $out "wiring_faults $faults"
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
section $out "end"
close $out
