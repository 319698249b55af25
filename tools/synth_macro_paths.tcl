# Timing of the register-file macro ports of a synthesized netlist
#   gatesyn tools/synth_macro_paths.tcl NETLIST TOP SDC REPORT LIB..

lassign $argv netlist top sdc report
set libs [lrange $argv 4 end]

# Read the netlist as written
puts "synth-macro-paths: reading $netlist"
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# Find the macros' read data and address pins
set read_data [get_pins -hierarchical -quiet */rdata_out*]
set read_addr [get_pins -hierarchical -quiet */raddr_in*]
set write_pins [concat [get_pins -hierarchical -quiet */wen_in] \
  [get_pins -hierarchical -quiet */wmask_in*] [get_pins -hierarchical -quiet */waddr_in*]]
if {[llength $read_data] == 0} {
  puts "synth-macro-paths: no macro read data pins in $top"
  exit 1
}
puts "synth-macro-paths: [llength $read_data] read data pins"

# Write the worst paths from the read data, then into the read and write ports
set channel [open $report w]
puts $channel "Paths from the macros' read data"
close $channel
report_checks -through $read_data -path_count 5 -format end >> $report
report_checks -through $read_data -path_count 1 -format full >> $report
set channel [open $report a]
puts $channel "\nPaths into the macros' read address"
close $channel
report_checks -through $read_addr -path_count 3 -format end >> $report
set channel [open $report a]
puts $channel "\nPaths into the macros' write enable, mask and address"
close $channel
report_checks -through $write_pins -path_count 3 -format end >> $report
report_checks -through $write_pins -path_count 1 -format full >> $report
puts "synth-macro-paths: paths in $report"
