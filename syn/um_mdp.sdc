# Urmia-MDP timing constraints

# Clock, 575 MHz in ps
set clock_period 1739
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Port budgets
set input_max  [expr {0.30 * $clock_period}]
set input_min  50
set output_max [expr {0.30 * $clock_period}]
set output_min 20

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -clock clk_i -max $input_max  $data_inputs
set_input_delay  -clock clk_i -min $input_min  $data_inputs
set_output_delay -clock clk_i -max $output_max $data_outputs
set_output_delay -clock clk_i -min $output_min $data_outputs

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
