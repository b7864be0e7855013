# Hold repair on the global routes comes after the flow's last repair of slew and load, and its
# buffers on the write data of the table macros each drive several macros far apart, some beyond
# the slew limit. Slew and load are therefore repaired once more, with the routes kept up to date.
global_route -start_incremental
repair_design_helper
detailed_placement
global_route -end_incremental -congestion_report_file $::env(REPORTS_DIR)/congestion_post_route_repair.rpt
estimate_parasitics -global_routing
