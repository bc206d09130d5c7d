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

# TIMING
# Setup and hold at both corners, and every endpoint that violates setup at the slow one.
proc checks_section {rpt name args} {
  set out [open $rpt a]
  section $out $name
  close $out
  report_checks -format end {*}$args >> $rpt
}
checks_section $rpt "setup WC worst" -path_delay max -corner WC -group_path_count 1
checks_section $rpt "setup WC violators" -path_delay max -corner WC -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0
checks_section $rpt "hold BC worst" -path_delay min -corner BC -group_path_count 1
checks_section $rpt "setup BC worst" -path_delay max -corner BC -group_path_count 1
checks_section $rpt "hold WC worst" -path_delay min -corner WC -group_path_count 1

# CLOCK REFERENCE
# The register that the port budget counts from (clock_reference.tcl), with its clock arrival
# after the clock port, the latest at WC and the earliest at BC, and the range over all
# register clock pins. The block's clock tree balances the references of the units. The
# section is left out when the hook wrote no reference file, which fails the table.
set reference_file [file join $::env(RESULTS_DIR) clock_reference.txt]
if {[file exists $reference_file]} {
  set in [open $reference_file]
  set reference [string trim [read $in]]
  close $in
  set reference_wc 0
  set reference_bc 0
  if {$reference ne ""} {
    set pin [get_pins $reference]
    set reference_wc [get_property $pin arrival_max_rise]
    set reference_bc [get_property $pin arrival_min_rise]
  }
  set clock_min ""
  set clock_max ""
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if {[string is double -strict $early] && ($clock_min eq "" || $early < $clock_min)} {
      set clock_min $early
    }
    if {[string is double -strict $late] && ($clock_max eq "" || $late > $clock_max)} {
      set clock_max $late
    }
  }
  if {$clock_min eq ""} {
    set clock_min 0
    set clock_max 0
  }
  set out [open $rpt a]
  section $out "clock reference"
  puts $out [format "reference_wc_ps %.1f" $reference_wc]
  puts $out [format "reference_bc_ps %.1f" $reference_bc]
  puts $out [format "clock_min_bc_ps %.1f" $clock_min]
  puts $out [format "clock_max_wc_ps %.1f" $clock_max]
  close $out
}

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
