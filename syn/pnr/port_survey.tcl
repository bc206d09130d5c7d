# INPUTS
# UNIT_TOP, UNIT_NETLIST, UNIT_LIBS (one corner), UNIT_SDC and UNIT_OUT come from the
# environment. The clock stays ideal.
foreach lib $::env(UNIT_LIBS) {
  read_liberty $lib
}
read_verilog $::env(UNIT_NETLIST)
link_design $::env(UNIT_TOP)
read_sdc $::env(UNIT_SDC)

# The reset is left out, as in synthesis, because its net is not buffered before placement.
set_false_path -from [get_ports -quiet rst_ni]
set out [open $::env(UNIT_OUT) w]

proc bus_of {name} {
  regsub {\[[0-9]+\]$} $name {} name
  regsub {__[0-9]+$} $name {} name
  return $name
}

proc is_port_pin {pin} {
  return [expr {[string first / [get_full_name $pin]] < 0}]
}

# Path delay in the unit and the number of cell outputs on it
proc path_figures {path_end} {
  set points [get_property $path_end points]
  set first [lindex $points 0]
  set last [lindex $points end]
  set start_pin [get_property $first pin]
  if {[is_port_pin $start_pin]} {
    set delay [expr {[get_property $last arrival] - [get_property $first arrival]}]
  } else {
    set delay [get_property $last arrival]
  }
  set cells 0
  foreach point $points {
    set pin [get_property $point pin]
    if {![is_port_pin $pin] && [get_property $pin direction] eq "output"} {
      incr cells
    }
  }
  return [list $delay $cells]
}

# BUSES
# Each bus of ports gets one line with its worst path, in ps from the clock edge or the
# input pin and without the budget, and the count of cell outputs on it:
#   in BUS BITS END DELAY CELLS SLACK
#   through IN_BUS OUT_BUS DELAY CELLS SLACK
#   out BUS BITS START DELAY CELLS SLACK FAILING REGISTER_DELAY
set buses [dict create]
foreach port [all_inputs] {
  if {[get_full_name $port] eq "clk_i"} continue
  dict lappend buses [list in [bus_of [get_full_name $port]]] $port
}
foreach port [all_outputs] {
  dict lappend buses [list out [bus_of [get_full_name $port]]] $port
}

set register_clocks [all_registers -clock_pins]
dict for {key ports} $buses {
  lassign $key direction bus
  set bits [llength $ports]
  if {$direction eq "out"} {
    set paths [find_timing_paths -path_delay max -to $ports -group_path_count 1 -endpoint_path_count 1]
    if {![llength $paths]} {
      puts $out "out $bus $bits none - - - 0"
      continue
    }
    set path_end [lindex $paths 0]
    set start [get_property [lindex [get_property $path_end points] 0] pin]
    set start_kind [expr {[is_port_pin $start] ? "input:[bus_of [get_full_name $start]]" : "register"}]
    lassign [path_figures $path_end] delay cells
    set slack [get_property $path_end slack]
    set failing [llength [find_timing_paths -path_delay max -to $ports -group_path_count $bits \
      -endpoint_path_count 1 -slack_max 0]]

    # Latest path from a register, which a feedthrough may hide
    set register_delay -
    set paths {}
    if {[llength $register_clocks]} {
      set paths [find_timing_paths -path_delay max -from $register_clocks -to $ports -group_path_count 1 \
        -endpoint_path_count 1]
    }
    if {[llength $paths]} {
      set register_delay [format %.1f [lindex [path_figures [lindex $paths 0]] 0]]
    }
    puts $out [format "out %s %d %s %.1f %d %.1f %d %s" $bus $bits $start_kind $delay $cells $slack \
      $failing $register_delay]
  } else {
    set paths [find_timing_paths -path_delay max -from $ports -group_path_count 1 -endpoint_path_count 1]
    if {![llength $paths]} {
      puts $out "in $bus $bits none - - -"
      continue
    }
    set path_end [lindex $paths 0]
    set end [get_property [lindex [get_property $path_end points] end] pin]
    set end_kind [expr {[is_port_pin $end] ? "output" : "register"}]
    lassign [path_figures $path_end] delay cells
    puts $out [format "in %s %d %s %.1f %d %.1f" $bus $bits $end_kind $delay $cells \
      [get_property $path_end slack]]

    # Feedthrough from this bus, to the output it reaches latest
    set paths [find_timing_paths -path_delay max -from $ports -to [all_outputs] -group_path_count 1 \
      -endpoint_path_count 1]
    if {[llength $paths]} {
      set path_end [lindex $paths 0]
      set end [get_property [lindex [get_property $path_end points] end] pin]
      lassign [path_figures $path_end] delay cells
      puts $out [format "through %s %s %.1f %d %.1f" $bus [bus_of [get_full_name $end]] $delay $cells \
        [get_property $path_end slack]]
    }
  }
}

# SUMMARY
set worst [lindex [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack] 0]
set wns [expr {[llength $worst] ? [get_property $worst slack] : 0}]
puts $out [format "wns %.1f" $wns]
puts $out "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
close $out
