# Layout sign-off figures

# Runs after the final report, on the routed design with extracted parasitics
set report_file [file join $::env(REPORTS_DIR) ndb_layout.rpt]
set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME)"

# Report the worst slack of each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $out [format "setup_slack %s %.2f" $corner $setup]
  puts $out [format "hold_slack %s %.2f" $corner $hold]
}

# Count cells and area without fill and tap cells
set block [ord::get_db_block]
set cell_count 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP" || [$master getType] == "CORE_SPACER"} {
    continue
  }
  incr cell_count
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $out "cells $cell_count"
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
