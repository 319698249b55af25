# Logic at the ports of a synthesized unit
#   gatesyn tools/port_logic.tcl NETLIST TOP SDC REPORT LIB..
# Writes one line a port bit: direction, port, kind (register, logic,
# constant or through), logic cells on the worst path, slack (ps), and the
# far end of that path and its kind (register or port).

lassign $argv netlist top sdc report
set libs [lrange $argv 4 end]

# Read the netlist as written
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# Classify a cell by its library name
proc cell_kind {cell} {
  set name [get_property $cell ref_name]
  if {[regexp {^(DFF|ASYNC_DFF|DHL|DLL|fakeregfile)} $name]} { return register }
  if {[regexp {^(BUF|INV|HB)} $name]} { return buffer }
  if {[regexp {^TIE} $name]} { return constant }
  return logic
}

# Follow a net back through buffers to the cell or port that drives it
proc driver_kind {port} {
  set net [get_nets [get_full_name $port]]
  while 1 {
    set drivers [get_pins -quiet -of_objects $net -filter "direction==output"]
    if {[llength $drivers] == 0} { return through }
    set cell [get_cells -of_objects [lindex $drivers 0]]
    set kind [cell_kind $cell]
    if {$kind ne "buffer"} { return $kind }
    set net [get_nets -of_objects [get_pins -of_objects $cell -filter "direction==input"]]
  }
}

# Follow a net forward through buffers, logic if any load is logic
proc load_kind {port} {
  set nets [list [get_nets [get_full_name $port]]]
  set kind register
  while {[llength $nets]} {
    set net [lindex $nets 0]
    set nets [lrange $nets 1 end]
    if {[llength [get_ports -quiet -of_objects $net -filter "direction==output"]]} {
      set kind through
    }
    foreach pin [get_pins -quiet -of_objects $net -filter "direction==input"] {
      set cell [get_cells -of_objects $pin]
      switch [cell_kind $cell] {
        logic { return logic }
        buffer { lappend nets [get_nets -of_objects [get_pins -of_objects $cell -filter "direction==output"]] }
      }
    }
  }
  return $kind
}

# Follow the worst slack back from an output to a register or an input
proc output_path {port} {
  set net [get_nets $port]
  set count 0
  while 1 {
    if {[llength [get_ports -quiet -of_objects $net -filter "direction==input"]]} {
      set far [get_full_name [get_ports -of_objects $net -filter "direction==input"]]
      return [list $count $far port]
    }
    set driver [get_pins -quiet -of_objects $net -filter "direction==output"]
    if {[llength $driver] != 1} { return [list $count - -] }
    set cell [get_cells -of_objects $driver]
    set kind [cell_kind $cell]
    if {$kind eq "register"} { return [list $count [get_full_name $driver] register] }
    if {$kind eq "logic"} { incr count }
    set net [get_nets -of_objects [worst_pin [get_pins -of_objects $cell -filter "direction==input"]]]
  }
}

# Follow the worst slack forward from an input to a register or an output
proc input_path {port} {
  set net [get_nets $port]
  set count 0
  while 1 {
    if {[llength [get_ports -quiet -of_objects $net -filter "direction==output"]]} {
      set far [get_full_name [get_ports -of_objects $net -filter "direction==output"]]
      return [list $count $far port]
    }
    set load [worst_pin [get_pins -quiet -of_objects $net -filter "direction==input"]]
    if {$load eq ""} { return [list $count - -] }
    set cell [get_cells -of_objects $load]
    set kind [cell_kind $cell]
    if {$kind eq "register"} { return [list $count [get_full_name $load] register] }
    if {$kind eq "logic"} { incr count }
    set net [get_nets -of_objects [worst_pin [get_pins -of_objects $cell -filter "direction==output"]]]
  }
}

proc worst_pin {pins} {
  set worst ""
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if {$slack eq "" || $slack eq "INF"} { continue }
    if {$worst eq "" || $slack < $worst_slack} {
      set worst $pin
      set worst_slack $slack
    }
  }
  return $worst
}

# Write every port bit
# The slack of a port is that of its worst path, which may pass through the
# unit from an input to an output.
proc port_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return [lsort -dictionary $names]
}

puts "port-logic: timing $top"
set channel [open $report w]
foreach port [port_names [all_inputs -no_clocks]] {
  if {$port eq "rst_ni"} { continue }
  set kind [load_kind [get_ports $port]]
  if {$kind ne "logic"} {
    puts $channel [join [list input $port $kind 0 - - -] \t]
    continue
  }
  set slack [format %.1f [get_property [get_ports $port] slack_max]]
  lassign [input_path $port] count far far_kind
  puts $channel [join [list input $port $kind $count $slack $far $far_kind] \t]
}
foreach port [port_names [all_outputs]] {
  set kind [driver_kind [get_ports $port]]
  if {$kind ne "logic"} {
    puts $channel [join [list output $port $kind 0 - - -] \t]
    continue
  }
  set slack [format %.1f [get_property [get_ports $port] slack_max]]
  lassign [output_path $port] count far far_kind
  puts $channel [join [list output $port $kind $count $slack $far $far_kind] \t]
}
close $channel
puts "port-logic: ports of $top in $report"
