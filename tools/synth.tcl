set top $::env(SYN_TOP)
set file_list $::env(SYN_FILES)
set sdc $::env(SYN_SDC)
set out $::env(SYN_OUT)

# Cell libraries first (the first sets the units), macro libraries last
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $::env(SYN_THREADS)

# The storage wrappers keep small arrays, macro tails and the 19-row flip plane in flops on
# purpose, so the limit is set above the largest of them (19 x 2048 bits).
set_memory_limit 65536

# File list: sources, +incdir+ folders and nested -f lists
proc read_file_list {path} {
  set sources {}
  set includes {}
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} continue
    if {[string match "+incdir+*" $line]} {
      lappend includes [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      lassign [read_file_list [string trim [string range $line 3 end]]] more_sources more_includes
      lappend sources {*}$more_sources
      lappend includes {*}$more_includes
    } else {
      lappend sources $line
    }
  }
  close $fh
  return [list $sources $includes]
}

lassign [read_file_list $file_list] sources includes
foreach dir $includes {
  read_rtl -include $dir
}
# A parent keeps its children as black boxes.
if {[info exists ::env(SYN_BLACKBOX)]} {
  foreach module $::env(SYN_BLACKBOX) {
    read_rtl -blackbox $module
  }
}
read_rtl -top $top {*}$sources

# Each unit of the top stays a module, so the area report gives its logic too.
if {[info exists ::env(SYN_KEEP)] && $::env(SYN_KEEP) ne ""} {
  set_keep_hierarchy {*}$::env(SYN_KEEP)
}
set_design_rules -same_polarity
# Parents that only wire their children write a wire between two ports as an assign.
if {[info exists ::env(SYN_PORT_BUFFERS)] && $::env(SYN_PORT_BUFFERS) eq "none"} {
  set_port_buffer -none
}
set_reset_inputs $::env(SYN_RESET)
read_sdc $sdc

# Resets stay unbuffered until placement, so synthesis times data pins only.
if {![catch {get_ports $::env(SYN_RESET)} reset_port] && [llength $reset_port]} {
  set_false_path -from $reset_port
}

# Aim at nine tenths of the period, so that the estimate of the layout keeps a tenth of it
# free on every path for what placement and routing add beyond the estimate.
set_layout_estimate -figures {aim 0.9}
# The stages folder is kept for the equivalence check of the routed netlist.
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  synthesize -stages $::env(SYN_STAGES)
} else {
  synthesize
}

report_estimate -path_count 4
report_worst_slack -max
report_worst_slack -min
report_tns -max
report_checks -path_count 10
report_design_area
report_cell_usage
report_memories
write_verilog $out/$top.v
