# Hold repair of units with wide inputs

# Buffer the remaining hold misses in passes of up to the cell count each
# Inputs of these units drive RAM macro pins or registers with little or no
# logic between. Each such bit needs buffers worth the clock tree's latency,
# and there are thousands of them, which passes the cap of a fifth of the
# cells that the flow's own hold repair keeps to. In a small unit one pass at
# the largest cap of 100 % may still not be enough, so the repair runs again
# on the grown design, at most HOLD_REPAIR_PASSES times.
set hold_margin $::env(HOLD_SLACK_MARGIN)
set passes $::env(HOLD_REPAIR_PASSES)
for {set pass 0} {$pass < $passes && [worst_slack -min] < $hold_margin} {incr pass} {
  repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100 \
    -warn_on_max_buffer_count -verbose
}
