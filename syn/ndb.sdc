# Nouadhibou-LDPC timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.

# Define the core clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Budget the ports against neighbors that register them
# A fifth of the period is left outside the block on either side (a register's
# clock-to-output delay plus routing across the die). The minimum output delay
# of -20 ps stands for a receiving register's hold time with no wire delay
# credited, so a driving unit is only held to keep its outputs 20 ps past the
# common clock edge. The minimum input delay is that same 20 ps and no more,
# because a larger one would let the receiving unit assume hold time that no
# driving unit is checked to give.
set input_max [expr {0.2 * $clock_period}]
set output_max [expr {0.2 * $clock_period}]
set output_min -20
set input_min [expr {-$output_min}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Drive inputs from a small buffer and load outputs like a few gate inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Time data pins only before placement
# The synchronous reset reaches every register through its data logic, and its
# net has no buffers until placement builds the reset tree. Timed as it stands,
# that one net of tens of thousands of loads would hide every real path, so the
# paths from the reset port are false in synthesis. Layout must remove this
# exception once the reset tree is buffered (unset_path_exceptions -from
# [get_ports rst_n]) and time the reset like any other input. A unit without
# a reset port, such as the check-node unit, has no such paths.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
