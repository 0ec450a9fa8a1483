# Hold repair of units with wide inputs

# Buffer the remaining hold misses without the flow's cap on hold buffers
# Inputs of these units drive RAM macro pins or registers with little or no
# logic between.
# Each such bit needs buffers worth the clock tree's latency, and there are
# thousands of them, which passes the cap of a fifth of the cells that the
# flow's own hold repair keeps to.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
