# HOLD REPAIR PAST THE DEFAULT BUFFER CAP
# Inputs may change 25 ps before the edge at the clock port (unit.sdc), while the registers
# and register files of a large unit see the clock 200 to 670 ps later. Units
# with thousands of input bits need more hold buffers than the 20% of their instances that
# repair_timing adds by default, so the repair after the clock tree is run again with a
# higher cap.
set setup_margin 0
if {[info exists ::env(SETUP_SLACK_MARGIN)] && $::env(SETUP_SLACK_MARGIN) ne ""} {
  set setup_margin $::env(SETUP_SLACK_MARGIN)
}
repair_timing -hold -hold_margin 0 -setup_margin $setup_margin -max_buffer_percent 60
detailed_placement
check_placement -verbose
