# Synthesis report

lassign $argv top folder sdc
set libs [lrange $argv 3 end]

# Read the cells and the netlist as written
foreach lib $libs {
  read_liberty $lib
}
read_rtl -top $top $folder/netlist.v
link_design -as_written $top
read_sdc $sdc

# Report the worst setup paths
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max

# Add up cells and area
set cell_count 0
set area 0.0
foreach cell [get_cells *] {
  incr cell_count
  set area [expr {$area + [get_property $cell area]}]
}
set slack [worst_slack -max]
if {$cell_count == 0 || $slack >= 1e29} {
  error "no cells or no timed path in $folder/netlist.v"
}

# Write the summary
set summary [open $folder/summary.txt w]
puts $summary [format "module             %s" $top]
puts $summary [format "worst setup slack  %.1f ps" $slack]
puts $summary [format "cells              %d" $cell_count]
puts $summary [format "area               %.1f um2" $area]
close $summary
