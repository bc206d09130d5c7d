# REFERENCE REGISTER
# The port budget counts from the clock at the unit's registers (unit.sdc). Now that the clock
# tree is built, the register clock pin of median arrival at WC becomes the reference of every
# input and output delay, and the repairs after the clock tree, which the flow skips
# (SKIP_CTS_REPAIR_TIMING), run here against it. A unit without registers keeps its clock port.
set arrivals {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {[string is double -strict $arrival]} {
    lappend arrivals [list $arrival [get_full_name $pin]]
  }
}
set budget_file [file join [file dirname [file normalize [info script]]] unit.sdc]
set reference_file [file join $::env(RESULTS_DIR) clock_reference.txt]
set out [open $reference_file w]
if {[llength $arrivals]} {
  set arrivals [lsort -real -index 0 $arrivals]
  lassign [lindex $arrivals [expr {[llength $arrivals] / 2}]] arrival ::io_reference_pin
  puts $out $::io_reference_pin
  puts "Clock reference $::io_reference_pin at $arrival ps of [llength $arrivals] register clock pins\
    ([lindex $arrivals 0 0] to [lindex $arrivals end 0])"
  source $budget_file
}
close $out

# REPAIR
repair_timing_helper
detailed_placement
check_placement -verbose

# HOLD REPAIR PAST THE DEFAULT BUFFER CAP
# Units with thousands of input bits can need more hold buffers than the 20% of their
# instances that repair_timing adds by default, so the hold repair is run again with a
# higher cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
