# HOLD
# The clock tree step's hold repair stops at its budget of buffers, a fifth of the cells, with
# ends still short: most are ports and short paths, which the 50 ps of uncertainty covers.
# This pass repairs setup first and then hold with twice that budget.
repair_timing -setup -hold -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 40
detailed_placement
check_placement -verbose
estimate_parasitics -placement
