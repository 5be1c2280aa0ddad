# insertion delay of the clock tree and launch latency of the input ports at every corner
proc rh_report_latency { path } {
  set report [open $path w]
  close $report
  foreach corner $::env(CORNERS) {
    set report [open $path a]
    puts $report "corner $corner"
    close $report
    report_clock_latency -clocks core_clock -scenes $corner >> $path
    report_checks -from [all_inputs -no_clocks] -path_delay min -scenes $corner -format full_clock \
      >> $path
  }
}
