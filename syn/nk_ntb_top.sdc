# Nikko-NTB timing constraints, in ps as in the ASAP7 cell libraries
set clock_period 1876.0
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 40.0 [get_clocks clk]
set_clock_uncertainty -hold 15.0 [get_clocks clk]

# port delays at the controllers' own registers
set input_max [expr {0.25 * $clock_period}]
set input_min 40.0
set output_max [expr {0.25 * $clock_period}]
set output_min -20.0

# The reset stays unbuffered until placement, so synthesis times data pins only. The layout
# sets nk_time_reset once the reset net is buffered, and then times rst_n like any input.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# port electrical
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# untimed reset before placement, timed again once the layout sets nk_time_reset
if {![info exists ::nk_time_reset] || !$::nk_time_reset} {
  set_false_path -from [get_ports rst_n]
} else {
  unset_path_exceptions -from [get_ports rst_n]
}
