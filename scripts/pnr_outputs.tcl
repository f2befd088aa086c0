# Outputs of a unit with logic between their flip-flop and the port

suppress_msg 1212
foreach lib $::env(RFL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RFL_NETLIST)
link_design $::env(RFL_DESIGN)
read_sdc $::env(RFL_SDC)

# Follow the worst path to each output. Buffers and inverters do not count as
# logic, because synthesis often takes the inverted output of a flip-flop.
set out [open $::env(RFL_OUTPUTS) w]
set registered 0
foreach port [get_ports -filter "direction == output" *] {
  set name [get_full_name $port]
  set ends [find_timing_paths -path_delay max -to $port -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] == 0} {
    puts $out "constant $name"
    continue
  }
  set path_end [lindex $ends 0]
  set logic 0
  foreach pin [[$path_end path] pins] {
    if {[$pin is_top_level_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    set cell [get_property [get_lib_cells -of_objects [get_cells -of_objects $pin]] name]
    if {![regexp {^(DFF|BUF|INV|fake)} $cell]} {
      incr logic
    }
  }
  set start [get_full_name [[[$path_end path] start_path] pin]]
  if {$logic == 0 && [string match */* $start]} {
    incr registered
  } else {
    puts $out "combinational $name from $start, $logic cells, slack [sta::format_time [$path_end slack] 1]"
  }
}
puts $out "registered $registered"
puts $out "end"
close $out
