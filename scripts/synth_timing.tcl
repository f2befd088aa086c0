# Pre-placement timing of the synthesized netlist

# Read the slow-corner libraries, the netlist and the constraints. Message
# 1212 is a known quirk of the platform's Liberty files.
suppress_msg 1212
foreach lib $::env(RFL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RFL_NETLIST)
link_design rfl_top
read_sdc $::env(RFL_SDC)

# Leave out recovery and removal checks: the reset nets get their buffer
# trees only at placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

set out [open $::env(RFL_TIMING_OUT) w]

proc ps {seconds} {
  return [sta::format_time $seconds 1]
}

# Count cells and flip-flops, and list the macros. The units are modules of
# their own in the netlist, so only leaf cells are counted.
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set macros {}
foreach cell $leaf_cells {
  set lib_cell [get_property [get_lib_cells -of_objects $cell] name]
  if {[string match fake* $lib_cell]} {
    lappend macros "macro [get_full_name $cell] $lib_cell"
  }
}
puts $out "cells [llength $leaf_cells]"
puts $out "macros [llength $macros]"
puts $out "registers [llength [all_registers -edge_triggered]]"
foreach line $macros {
  puts $out $line
}

# Report the worst path from the reset synchronizer on its own, then leave
# such paths out. Its output drives every asynchronous reset pin through one
# unbuffered net, so before placement their delay means nothing.
set reset_cells [get_cells u_reset_sync.*]
if {[llength $reset_cells] == 0} {
  error "no reset synchronizer cells found"
}
set reset_ends [find_timing_paths -path_delay max -from $reset_cells \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
set reset_failing 0
foreach path_end $reset_ends {
  if {[$path_end slack] < 0} {
    incr reset_failing
  }
}
puts $out "reset_endpoints [llength $reset_ends]"
puts $out "reset_failing $reset_failing"
if {[llength $reset_ends] > 0} {
  set path_end [lindex $reset_ends 0]
  puts $out "reset_worst [ps [$path_end slack]] [get_full_name [[[$path_end path] start_path] pin]]\
 [get_full_name [[$path_end vertex] pin]]"
}
set_false_path -from $reset_cells

# Write every timed endpoint with its worst path, worst first
set ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
set excluded 0
foreach path_end $ends {
  set role [$path_end check_role]
  if {$role ne "setup" && $role ne "output setup"} {
    incr excluded
    continue
  }
  set path [$path_end path]
  set start [get_full_name [[$path start_path] pin]]
  set end [get_full_name [[$path_end vertex] pin]]
  puts $out "path [ps [$path_end slack]] $start $end"
}
puts $out "excluded $excluded"
puts $out "end"
close $out

# Keep the full report of the worst path for reading
report_checks -path_delay max -group_path_count 1 -fields {fanout capacitance slew} \
  > $::env(RFL_WORST_PATH)
