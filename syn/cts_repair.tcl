# Setup and hold repair after the clock tree, in place of the flow's own call. A unit's port
# paths see the part of the insertion delay that port_clock does not carry, most of it at WC, so
# hold repair needs delay cells: the platform's hold buffers (HB*xp67) are on its dont-use list
# with every other xp cell, and are allowed here for hold repair alone, with a larger share of
# buffers than the default 20 percent. Hold is repaired at both corners. Routing lowers the hold
# slack at BC, so the margin here is 20 ps above the one of the repair after global routing, which
# then has few endpoints left to fix with ordinary buffers.
repair_timing -setup -setup_margin 0 -verbose
unset_dont_use [get_lib_cells {HB1xp67_ASAP7_75t_R HB2xp67_ASAP7_75t_R HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R}]
repair_timing -hold -hold_margin [expr {$::env(HOLD_SLACK_MARGIN) + 20}] -max_buffer_percent 60 \
  -verbose
detailed_placement
check_placement -verbose

# port latency against the tree just built, read by pnr_report.py
estimate_parasitics -placement
source [file join [file dirname [info script]] clock_latency.tcl]
rh_report_latency $::env(REPORTS_DIR)/rh_cts_latency.txt
