# Nouadhibou-LDPC synthesis constraints

# Start from the timing constraints
source [file join [file dirname [info script]] ndb.sdc]

# Keep a setup margin in synthesis
# Synthesis trades spare time for area until its own estimate of the layout
# just meets the clock, and on the whole build the timing report, with wire
# loads by fan-out, has come out up to 250 ps behind that estimate. The
# margin keeps the netlist ahead of the report. The report and the layout
# time the netlist against ndb.sdc alone, at the full period.
set_clock_uncertainty -setup 150 [get_clocks clk]
