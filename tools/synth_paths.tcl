# Timing of a synthesized netlist
#   gatesyn tools/synth_paths.tcl NETLIST TOP SDC REPORT LIB..

lassign $argv netlist top sdc report
set libs [lrange $argv 4 end]

# Read the netlist as written
puts "synth-paths: reading $netlist"
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# Write the worst endpoints, summary first
puts "synth-paths: timing $top"
report_worst_slack -max > $report
report_tns -max >> $report
report_checks -path_count 10 -format end >> $report
report_checks -path_count 10 -format full >> $report

# Write the worst register-to-register endpoints
set registers [all_registers]
report_checks -from $registers -to $registers -path_count 10 -format end >> $report
report_checks -from $registers -to $registers -path_count 10 -format full >> $report

# Group registers by their instance below the top
set groups [dict create]
foreach register $registers {
  set name [get_name $register]
  set dot [string first . $name]
  set group [expr {$dot < 0 ? $top : [string range $name 0 [expr {$dot - 1}]]}]
  dict lappend groups $group $register
}

# Write the worst endpoint of each group
dict for {group ends} $groups {
  set channel [open $report a]
  puts $channel "\nWorst endpoints in $group ([llength $ends] registers)"
  close $channel
  report_checks -to $ends -path_count 3 -format end >> $report
  report_checks -to $ends -path_count 1 -format full >> $report
}
puts "synth-paths: worst endpoints in $report"
