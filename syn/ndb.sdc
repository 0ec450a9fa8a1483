# Nouadhibou-LDPC timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.

# Define the core clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Budget the ports against neighbors that register them
# A fifth of the period is left outside the block on either side (a register's
# clock-to-output delay plus routing across the die). The minimum input delay
# is a fast clock-to-output time alone, and the minimum output delay of -20 ps
# stands for a receiving register's hold time with no wire delay credited.
# The synchronous reset is timed like any other input because it is sampled by
# the clock.
set input_max [expr {0.2 * $clock_period}]
set input_min 50
set output_max [expr {0.2 * $clock_period}]
set output_min -20

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Drive inputs from a small buffer and load outputs like a few gate inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
