# layout of one reduced build of sco_top on asap7, from the synthesized netlist
# SCO_ROOT, SCO_NETLIST and SCO_BUILD_TAG come from the make target

export PLATFORM         = asap7
export DESIGN_NAME      = sco_top
export DESIGN_NICKNAME  = sco_top_$(SCO_BUILD_TAG)

export SYNTH_NETLIST_FILES = $(SCO_NETLIST)
export SDC_FILE            = $(SCO_ROOT)/syn/constraints.sdc

# the units stay modules of their own through the layout, for the equivalence check
export OPENROAD_HIERARCHICAL = 1

# macros of the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Macros are placed by syn/pnr/macros.tcl in columns at the core edges, a full halo apart. The
# macro placer narrowed the halo between neighbours to about 1 um, and the router then left M4
# spacing faults at those edges. Rows stop one halo short of every macro, so the pin side of
# each column keeps a channel that holds wires alone.
export MACRO_PLACE_HALO    = 10 10
export MACRO_PLACEMENT_TCL = $(SCO_ROOT)/syn/pnr/macros.tcl
export MACRO_ROWS_HALO_X   = 10
export MACRO_ROWS_HALO_Y   = 10

# slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Hold repair keeps a margin for the extracted parasitics of the routed wires. The table macros'
# write data lost up to 30 ps of hold slack between the global and the detailed route.
export HOLD_SLACK_MARGIN = 40

# Hold repair keeps 60 ps of estimated setup slack. Inputs are held against the earliest arrival of
# the register clock at both corners, so at the slow corner their hold buffers land on the APB paths
# into the shadow bank, which lost up to 35 ps of setup between the estimate and the routed layout.
export SETUP_SLACK_MARGIN = 60

export NUM_CORES ?= 3

# Earliest clock arrival in ps that the placement estimate may show after the tree, at either
# corner (syn/pnr/early_sinks.tcl). It lies 50 ps above the ports' 200 ps, because routing put the
# early macro clock pins 22 to 28 ps earlier than that estimate.
export CLOCK_ARRIVAL_FLOOR = 250

# hooks
export POST_FLOORPLAN_TCL    = $(SCO_ROOT)/syn/pnr/time_resets.tcl
export POST_CTS_TCL          = $(SCO_ROOT)/syn/pnr/port_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(SCO_ROOT)/syn/pnr/route_repair.tcl
export PRE_DETAIL_ROUTE_TCL  = $(SCO_ROOT)/syn/pnr/pin_access.tcl
export POST_FINAL_REPORT_TCL = $(SCO_ROOT)/syn/pnr/signoff.tcl
