# Urmia-MDP timing constraints

# Clock, 575 MHz in ps
set clock_period 1739
set clock_uncertainty 50
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_uncertainty [get_clocks clk_i]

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

# Port groups
# A connection with logic after the driver's last register and before the
# receiver's first register is timed in both unit layouts, so its output
# delay at the driver and its input delay at the receiver add up to the
# period plus the uncertainty, and the logic at both ends fits in one period.
# The split left both ends about the same slack in their units' netlists
# at the default delays. Each group lists its output ports, their maximum
# output delay in ps, and the input ports that receive them. The whole
# design times these paths itself and keeps the defaults. Synthesis returns
# the current design as an object and the router as a name.
set design [current_design]
catch {set design [get_name $design]}
set pair_delay [expr {$clock_period + $clock_uncertainty}]
set port_groups {}

# Descriptor request ready, from the request valid through um_ld
lappend port_groups {desc_req_ready um_ld desc_req_ready_o 580 um_jobq desc_req_ready_i}
# Job ready, from the control state of um_ld
lappend port_groups {job_ready um_ld job_ready_o 980 um_jobq job_ready_i}
# Record request ready, from the record output pointer of um_st
lappend port_groups {rec_req_ready um_st rec_req_ready_o 1030 um_jobq rec_req_ready_i}
# Record request valid, decoded from the record state of um_jobq
lappend port_groups {rec_req_valid um_jobq rec_req_valid_o 1160 um_st rec_req_valid_i}
# Re-read request, selected from the context table by the re-read context
lappend port_groups {reread um_seq {reread_addr_o reread_block_exp_o reread_fmt_o reread_job_o
  reread_order_o reread_ring_o} 850 um_ld {reread_addr_i reread_block_exp_i reread_fmt_i
  reread_job_i reread_order_i reread_ring_i}}
# Re-read ready, from the control state of um_ld
lappend port_groups {reread_ready um_ld reread_ready_o 1250 um_seq reread_ready_i}
# Store reservation ready, from the reservation itself through um_st
lappend port_groups {resv_ready um_st resv_ready_o 940 um_seq resv_ready_i}
# Ring enable, gated by the start of each ring
lappend port_groups {ring_enable um_regs {ring_cfg_o[212] ring_cfg_o[425] ring_cfg_o[638]
  ring_cfg_o[851]} 820 um_jobq {ring_cfg_i[212] ring_cfg_i[425] ring_cfg_i[638] ring_cfg_i[851]}}
# Ring busy, from the current record of um_jobq
lappend port_groups {ring_busy um_jobq {ring_status_o[18] ring_status_o[69] ring_status_o[120]
  ring_status_o[171]} 990 um_regs {ring_status_i[18] ring_status_i[69] ring_status_i[120]
  ring_status_i[171]}}
# Start ready, from the start itself through um_seq. um_gmd and um_evd AND it
# with the start valid at their inputs, and both ports of that handshake take
# the group's input delay, although the start valid leaves a register of um_ld.
lappend port_groups {start_ready um_seq start_ready_o 950 um_ld start_ready_i}
lappend port_groups {start_ready um_seq start_ready_o 950 um_gmd {start_valid_i start_ready_i}}
lappend port_groups {start_ready um_seq start_ready_o 950 um_evd {start_valid_i start_ready_i}}

foreach group $port_groups {
  lassign $group name driver outputs output_delay receiver inputs
  if {$design eq $driver} {
    set ports $outputs
    set direction output
  } elseif {$design eq $receiver} {
    set ports $inputs
    set direction input
  } else {
    continue
  }
  foreach port $ports {
    if {[llength [get_ports -quiet $port]] == 0} {
      error "constraints: port group $name, no port $port in $design"
    }
  }
  if {$direction eq "output"} {
    set_output_delay -clock clk_i {*}$reference -max $output_delay [get_ports $ports]
  } else {
    set input_delay [expr {$pair_delay - $output_delay}]
    set_input_delay -clock clk_i {*}$reference -max $input_delay [get_ports $ports]
  }
  puts "constraints: port group $name in $design"
}

# Fed-through connections
# Three ready outputs of the groups above are formed from an input of the
# same unit, so the path from that input to the output runs inside the
# unit. Each of these inputs comes straight from a register of the
# neighbouring unit, so the connection is given 250 ps from the clock to
# the receiving port, for that register's clock-to-output and the wire
# between the units, and not 30% of the period. The receiver takes 250 ps
# as its maximum input delay. The driver's own timing subtracts the
# uncertainty, so its output delay is the period less the uncertainty less
# 250 ps (1,439 ps), which holds its port to the same 250 ps. Each entry
# lists the driving unit and its outputs, then the receiving unit and its
# inputs.
set registered_input_max 250
set registered_output_max [expr {$clock_period - $clock_uncertainty - $registered_input_max}]
set fed_through {
  {um_seq  {resv_valid_o resv_o}         um_st  {resv_valid_i resv_i}}
  {um_ld   {start_valid_o start_o}       um_seq {start_valid_i start_i}}
  {um_jobq {desc_req_valid_o desc_req_o} um_ld  {desc_req_valid_i desc_req_i}}
}
foreach entry $fed_through {
  lassign $entry driver outputs receiver inputs
  if {$design eq $driver} {
    set ports $outputs
    set direction output
  } elseif {$design eq $receiver} {
    set ports $inputs
    set direction input
  } else {
    continue
  }
  foreach port $ports {
    if {[llength [get_ports -quiet $port]] == 0} {
      error "constraints: fed-through port $port missing in $design"
    }
  }
  if {$direction eq "output"} {
    set_output_delay -clock clk_i {*}$reference -max $registered_output_max [get_ports $ports]
  } else {
    set_input_delay -clock clk_i {*}$reference -max $registered_input_max [get_ports $ports]
  }
  puts "constraints: fed-through ${direction}s $ports of $design"
}

# Reset
# rst_ni is released in step with clk_i, so its release is timed as recovery
# and removal, as is that of the reset stage of um_regs, which resets the
# other units. Synthesis leaves both reset nets unbuffered for layout, so
# both are cut until the layout steps, for which config.mk sets
# UM_RESET_TIMED.
if {![info exists ::env(UM_RESET_TIMED)] || $::env(UM_RESET_TIMED) != 1} {
  set_false_path -from [get_ports rst_ni]
  set reset_stage [get_cells -quiet -hierarchical *core_rst_q*]
  if {[llength $reset_stage] > 0} {
    set_false_path -from $reset_stage
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
