# worst setup and hold slack of a finished layout at every corner, with the routed parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

if {![file exists $::env(RESULTS_DIR)/6_final.spef]} {
  puts stderr "pnr_corners: no 6_final.spef"
  exit 1
}
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

# Routing can move the earliest sink, so the ports are timed against the earliest sink of the
# routed tree, not the one that the repair after the clock tree took.
source [file join [file dirname [info script]] port_delays.tcl]
rh_port_delays [rh_port_reference]

set path $::env(REPORTS_DIR)/rh_corners.txt
set report [open $path w]
close $report
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set report [open $path a]
    puts -nonewline $report "corner $corner $check "
    close $report
    report_checks -scenes $corner -path_delay $check -format slack_only -digits 1 >> $path
  }
}

source [file join [file dirname [info script]] clock_latency.tcl]
rh_report_latency $::env(REPORTS_DIR)/rh_latency.txt
