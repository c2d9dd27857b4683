# times in ps and loads in fF, the units of the standard-cell libraries
set input_max    1200
set input_min    100
set output_max   1200
set output_min   -50

create_clock -name clk -period 3000 [get_ports clk_i]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk $outputs
set_output_delay -min $output_min -clock clk $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# A unit's rst_ni is the reset synchronizer's registered output, so it keeps the input budgets
# above and its release is timed (recovery and removal at every reset pin, and the paths into
# the readies). Only the block's own rst_ni, which feeds the synchronizer (u_reset_sync) alone,
# is asynchronous.
if {[llength [get_cells -quiet u_reset_sync.*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
