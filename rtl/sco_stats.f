rtl/sco_stats_pkg.sv
rtl/sco_stats_lanes.sv
rtl/sco_stats_slot.sv
rtl/sco_stats_variation.sv
rtl/sco_stats_flags.sv
rtl/sco_stats_port.sv
rtl/sco_stats.sv
