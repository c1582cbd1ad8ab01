# ASAP7 libraries are in ps and fF
set clk_period 2353

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# PORT DELAYS
# The surrounding SoC logic gets 30 % of the cycle on either side of the core.
set io_max [expr {round(0.3 * $clk_period)}]
set input_min 50
set output_min 20

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# EXCEPTIONS
# Paths from i_rst_n are not timed before placement. Reset is synchronous and ends only on
# data pins, but in the hierarchical netlist the top-level reset net drives every unit
# unbuffered (about 600 pins), so its delay there is meaningless. Runs that place the design
# set FL_TIME_RESET=1 so the buffered reset tree is timed.
if {![info exists ::env(FL_TIME_RESET)] || $::env(FL_TIME_RESET) != 1} {
  set_false_path -from [get_ports i_rst_n]
}
