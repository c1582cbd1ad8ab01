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
# None. Reset is synchronous, so i_rst_n ends only on flop data pins and is timed like data.
# There are no recovery or removal checks, and abc buffers the reset tree at synthesis.
