# HOLD REPAIR PAST THE DEFAULT BUFFER CAP
# Inputs may change 25 ps before the edge at the clock port (unit.sdc), while the registers
# and register files of a large unit see the clock 200 to 670 ps later. Units
# with thousands of input bits need more hold buffers than the 20% of their instances that
# repair_timing adds by default, so the repair after the clock tree is run again with a
# higher cap.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60
detailed_placement
check_placement -verbose
