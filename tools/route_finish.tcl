# ROUTER FINISHING STEP
# The design's own hook calls the router again while violations remain and their count
# falls. Markers left after that are mended by laypnr's finishing step, and the router's
# report is written again by a check of the whole layout, so the table counts what remains.
source $::env(DESIGN_DIR)/route_again.tcl

if {$left > 0} {
  puts "Finishing step, from $left violations"
  set finished [finish_route]
  drt::check_drc -output_file $drc_report
  set left [route_violations $drc_report]
  puts "Finishing step: $finished markers by its own count, $left violations by the check"
}
