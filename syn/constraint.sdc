# ASAP7 libraries are in ps and fF
set clk_period 2353

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# SOC CLOCK REFERENCE
# Port delays are referred to the clock pin of one core flop, not to the ideal clock. The SoC tree
# is balanced to ours, and once the clock is propagated that pin carries the core's insertion delay
# at each corner (about 540 ps at WC and 360 ps at BC in the forwarding unit), which a virtual
# clock with one fixed latency cannot follow. Before clock tree synthesis the pin arrival is zero.
# RAM macros are skipped because their clock pins sit at the ends of the tree.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
if {[llength $flop_clock_pins] == 0} {
  error "no flop clock pin to refer the port delays to"
}
set soc_reference [get_pins [lindex [lsort $flop_clock_pins] 0]]

# PORT DELAYS
# SoC logic outside the core gets 30 % of the cycle on either side.
set io_max [expr {round(0.3 * $clk_period)}]
# Fastest SoC launch at BC is a register clock-to-output with a short wire.
set input_min 50
# A SoC register captures a core output directly and needs about its BC hold time.
set output_min 20

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock -reference_pin $soc_reference $data_inputs
set_input_delay -min $input_min -clock core_clock -reference_pin $soc_reference $data_inputs
set_output_delay -max $io_max -clock core_clock -reference_pin $soc_reference [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $soc_reference [all_outputs]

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
