# Urmia-MDP timing constraints

# Clock, 575 MHz in ps
set clock_period 1739
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Port budgets
# A neighbouring unit takes 30% of the period on its side of a port, in
# either direction. The minimum input delay stands for the clock-to-output
# of the neighbour's register at the fast corner (about 40 ps) and its port
# wire. The minimum output delay is the part of the neighbour's path from
# the port to its register that exceeds the register's hold time.
set input_max  [expr {0.30 * $clock_period}]
set input_min  50
set output_max [expr {0.30 * $clock_period}]
set output_min 20

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port reference
# The register at the far end of a port hangs on the same balanced clock
# tree as this unit's own registers, so port delays count from the clock at
# one of them, the first by name, and not from the ideal edge. Behind the
# tree that pin has its real arrival at each corner, which is within the
# tree's skew of every other register's (26 ps at the slow corner and 20 ps
# at the fast one in the um_regs layout). The same arrival holds for setup
# and hold, and for inputs and outputs. A fixed source latency on a virtual
# clock fits neither both corners nor every unit, as the insertion measured
# at the registers ranged from 52 to 72 ps at the fast corner and from 84
# to 111 ps at the slow one in um_regs, and reached 192 ps at the fast
# corner in um_st. Before the tree, or without registers, the pin's arrival
# is the ideal edge, as for a port delay on the clock alone.
set register_clocks {}
foreach pin [get_pins -quiet [all_registers -edge_triggered -clock_pins]] {
  lappend register_clocks [get_full_name $pin]
}
set port_reference [lindex [lsort $register_clocks] 0]

if {$port_reference ne ""} {
  puts "constraints: port delays from the clock at $port_reference"
  set reference [list -reference_pin [get_pins $port_reference]]
} else {
  puts "constraints: no register, port delays from the clock edge"
  set reference {}
}

set_input_delay  -clock clk_i {*}$reference -max $input_max  $data_inputs
set_input_delay  -clock clk_i {*}$reference -min $input_min  $data_inputs
set_output_delay -clock clk_i {*}$reference -max $output_max $data_outputs
set_output_delay -clock clk_i {*}$reference -min $output_min $data_outputs

# Reset
# rst_ni is released in step with clk_i, so its release is timed as recovery
# and removal. Synthesis leaves the reset net unbuffered for layout, so it is
# cut until the layout steps, for which config.mk sets UM_RESET_TIMED.
if {![info exists ::env(UM_RESET_TIMED)] || $::env(UM_RESET_TIMED) != 1} {
  set_false_path -from [get_ports rst_ni]
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
