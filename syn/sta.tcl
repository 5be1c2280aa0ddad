# slow-corner timing of a synthesized netlist, before placement
set libs [glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*]
lappend libs $::env(RH_PLATFORM)/lib/NLDM/fakeregfile_128x64.lib
if {[llength $libs] < 6} {
  puts stderr "sta: slow-corner libraries missing"
  exit 1
}
foreach lib $libs {
  read_liberty $lib
}

read_verilog $::env(RH_NETLIST)
link_design $::env(RH_TOP)
read_sdc $::env(RH_SDC)

# the clock stays ideal because the netlist has no clock tree yet
# recovery and removal are left out because the reset net is not buffered until placement
set sta_recovery_removal_checks_enabled 0
set report [open $::env(RH_REPORT) w]
puts $report "netlist $::env(RH_NETLIST)"
close $report

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 >> $::env(RH_REPORT)
report_checks -path_delay min -group_path_count 5 -digits 1 >> $::env(RH_REPORT)
report_tns -digits 1 >> $::env(RH_REPORT)
report_worst_slack -max -digits 1 >> $::env(RH_REPORT)
report_worst_slack -min -digits 1 >> $::env(RH_REPORT)
