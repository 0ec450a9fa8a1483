# Nouadhibou-LDPC layout constraints

# Start from the synthesis constraints
source [file join [file dirname $::env(SDC_FILE)] ndb.sdc]

# Time the reset like any other input
# Placement buffers the reset net, so the synthesis exception on it is
# removed here.
if {[llength [get_ports -quiet rst_n]] > 0} {
  unset_path_exceptions -from [get_ports rst_n]
}

# Clock insertion delay at the top level, in ps per corner
# In the chip the registers that drive and receive a unit's ports hang on one
# balanced tree with the unit, so they see the clock at one common latency,
# not at the latency of the unit's own tree. Each unit's tree is propagated as
# built, so the difference is timed on every port path. The top-level tree
# can delay a shallow unit's clock but cannot advance a deep one's, so the
# figures are the middle of the deepest unit tree as routed, that of the
# decoder core laid out whole (414 to 472 ps at WC and 252 to 292 ps at BC).
# The clock tree step delays shallower trees to about the WC figure. At
# BC these end earlier than the figure, because a chain of buffers speeds up
# more than the scheduler's long wires, and their outputs need hold buffers
# for it.
set top_clock_latency {WC 440 BC 270}

# Refer the ports to virtual clocks at that latency
# The flow times both corners from one set of constraints, and a clock's
# early and late latency split setup from hold, not one corner from the
# other. Inputs are therefore launched at the slow corner's figure and
# outputs captured at the fast corner's. Setup and hold of inputs at WC and
# hold of outputs at BC are exact, and setup of outputs at WC is pessimistic
# by the difference. Input hold at BC and output hold at WC come out
# optimistic, but a tree and the paths scale alike between corners, so they
# follow from the exact checks. The report hook times each corner again at
# its own figure. Source latency is used because the ideal latency of a
# virtual clock is dropped once the real clock is propagated.
create_clock -name top_clk_launch -period $clock_period
create_clock -name top_clk_capture -period $clock_period
set_clock_latency -source [dict get $top_clock_latency WC] [get_clocks top_clk_launch]
set_clock_latency -source [dict get $top_clock_latency BC] [get_clocks top_clk_capture]

# Move the port budgets onto those clocks
unset_input_delay -clock clk $data_inputs
unset_output_delay -clock clk [all_outputs]
set_input_delay -clock top_clk_launch -max $input_max $data_inputs
set_input_delay -clock top_clk_launch -min $input_min $data_inputs
set_output_delay -clock top_clk_capture -max $output_max [all_outputs]
set_output_delay -clock top_clk_capture -min $output_min [all_outputs]
