# The stock hold repair after the clock tree stops at its buffer budget on this build and leaves
# the table macros' write data short at the fast corner. Ends that still miss get buffers from a
# larger budget.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose
detailed_placement
check_placement -verbose
