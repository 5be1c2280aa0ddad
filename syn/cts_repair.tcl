# Setup and hold repair after the clock tree, in place of the flow's own call. The ports are first
# moved from the clock edge to the earliest sink of the new tree, so that hold repair on the port
# paths adds only the delay that the tree's own skew asks for. The platform's hold buffers
# (HB*xp67) are on its dont-use list with every other xp cell, and are allowed here for hold repair
# alone, with a larger share of buffers than the default 20 percent. Hold is repaired at both
# corners. Routing lowers the hold slack at BC, so the margin here is 20 ps above the one of the
# repair after global routing, which then has few endpoints left to fix with ordinary buffers.
source [file join [file dirname [info script]] port_delays.tcl]
set_propagated_clock [all_clocks]
set reference [rh_port_reference]
puts "port reference: [expr {$reference eq {} ? {clock edge} : $reference}]"
rh_port_delays $reference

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
