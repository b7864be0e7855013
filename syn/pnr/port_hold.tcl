# The tree leaves the clock pins of some macros in u_solver early, below the ports' range at the
# fast corner. Those under CLOCK_ARRIVAL_FLOOR get buffer stages before hold is repaired.
source [file join [file dirname [info script]] early_sinks.tcl]
delay_early_sinks $::env(CLOCK_ARRIVAL_FLOOR) BUFx4_ASAP7_75t_R 8

# Output hold is repaired against 150 ps more clock uncertainty than the ports' own 50 ps, which is
# taken back before the constraints are written. The placement estimate put the output paths 50 to
# 160 ps later at the fast corner than the extracted routing, while the cell that drives each
# output port was kept as synthesized and drove a long wire to its pin, and because the estimated
# tree is about 40 ps longer than the routed one.
set_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_reg] 200

# The stock repair stops at its buffer budget on this build, so this one gets twice that budget.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 40 -verbose
unset_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_reg]

detailed_placement
check_placement -verbose
