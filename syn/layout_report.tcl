# Layout sign-off figures

# Runs after the final report, on the routed design with extracted parasitics
set report_file [file join $::env(REPORTS_DIR) ndb_layout.rpt]
set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME)"

# Report the worst slack under the constraints as the flow ran them
puts $out [format "flow_setup_slack %.2f" [worst_slack -max]]
puts $out [format "flow_hold_slack %.2f" [worst_slack -min]]

# Read the top-level clock latency of each corner from the constraints
# The final stage clears SDC_FILE, so the file is found beside this script.
set sdc_file [file join [file dirname [info script]] layout.sdc]
set sdc [open $sdc_file]
set latency_lines [regexp -all -inline -line \
  {^set top_clock_latency \{WC ([0-9.]+) BC ([0-9.]+)\}$} [read $sdc]]
close $sdc
if {[llength $latency_lines] != 3} {
  error "no single top_clock_latency line in $sdc_file"
}
set top_latency [dict create WC [lindex $latency_lines 1] BC [lindex $latency_lines 2]]
set port_clocks [get_clocks {top_clk_launch top_clk_capture}]

# Time each corner with the port clocks at that corner's own latency
foreach corner $::env(CORNERS) {
  set_clock_latency -source [dict get $top_latency $corner] $port_clocks
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $out [format "setup_slack %s %.2f" $corner $setup]
  puts $out [format "hold_slack %s %.2f" $corner $hold]
  puts $out [format "clock_latency %s %.2f" $corner [dict get $top_latency $corner]]
}

# Report the unit's own clock tree at each corner
# The rising edge's earliest and latest arrival at the register clock pins are
# the first latency line of the report.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clock clk -corner $corner -digits 2
  set text [sta::redirect_string_end]
  if {![regexp -line {^ *([0-9.]+) +([0-9.]+) latency$} $text -> early late]} {
    error "no clock latency of clk at $corner"
  }
  puts $out [format "tree_latency_min %s %.2f" $corner $early]
  puts $out [format "tree_latency_max %s %.2f" $corner $late]
}

# Put back the latencies that the flow ran with
set_clock_latency -source [dict get $top_latency WC] [get_clocks top_clk_launch]
set_clock_latency -source [dict get $top_latency BC] [get_clocks top_clk_capture]

# Count cells and area without fill and tap cells
set block [ord::get_db_block]
set cell_count 0
set hold_count 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP" || [$master getType] == "CORE_SPACER"} {
    continue
  }
  incr cell_count
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_count
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $out "cells $cell_count"
puts $out "hold_buffers $hold_count"
puts $out [format "area %.1f" $area]

# Count signal nets with pins but no routed wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"

# Count the detailed router's remaining rule violations
# Global route also leaves congestion markers in the database, which are not
# rule violations, so only the category DRC is counted.
set drc_count 0
foreach marker_category [$block getMarkerCategories] {
  if {[$marker_category getName] == "DRC"} {
    set drc_count [expr {$drc_count + [$marker_category getMarkerCount]}]
  }
}
puts $out "drc_markers $drc_count"
puts $out "end"
close $out
puts "layout figures in $report_file"
