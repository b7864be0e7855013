# Kept modules get no new ports from any step, so each unit of the routed netlist keeps the ports
# of its RTL for the equivalence check. The setting is stored in the design for the later steps.
set_opt_config -keep_module_ports 1
report_opt_config

source [file dirname [info script]]/../syn/pnr/keep_port_drivers.tcl
