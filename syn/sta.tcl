# slow-corner timing of a synthesized netlist, before placement
set libs [glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*]
set macro_libs [glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/fakeram*.lib \
  $::env(RH_PLATFORM)/lib/NLDM/fakeregfile*.lib]
if {[llength $libs] < 5 || [llength $macro_libs] < 18} {
  puts stderr "sta: slow-corner or macro libraries missing"
  exit 1
}
lappend libs {*}$macro_libs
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

# leaf cells, flops and macro bits over the whole hierarchy
set cells 0
set flops 0
set macros 0
set macro_bits 0
set black_boxes {}
set parent_cells [dict create]
set parent_flops [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  if {[get_property $cell liberty_cell] in {"" NULL}} {
    lappend black_boxes [get_property $cell ref_name]
    continue
  }
  incr cells
  set ref [get_property $cell ref_name]
  set flop [regexp {^(DFF|DHL|DLL|SDF|ASYNC_DFF)} $ref]
  incr flops $flop
  set parent "(top level)"
  regexp {^((?:[^/\\]|\\.)*)/} [get_full_name $cell] -> parent
  dict incr parent_cells $parent
  dict incr parent_flops $parent $flop
  if {[regexp {^fake[a-z]*7?_(\d+)x(\d+)} $ref -> words width]} {
    incr macros
    incr macro_bits [expr {$words * $width}]
  }
}
set report [open $::env(RH_REPORT) a]
puts $report "cells $cells flops $flops macros $macros macro_bits $macro_bits"
if {[llength $black_boxes] > 0} {
  set counts {}
  foreach ref [lsort -unique $black_boxes] {
    lappend counts "$ref [llength [lsearch -all $black_boxes $ref]]"
  }
  puts $report "black boxes [llength $black_boxes]: [join $counts {, }]"
}
# leaf cells under each instance of the top module
foreach parent [lsort [dict keys $parent_cells]] {
  puts $report [format "instance %s cells %d flops %d" $parent [dict get $parent_cells $parent] \
    [dict get $parent_flops $parent]]
}
close $report

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 >> $::env(RH_REPORT)
report_checks -path_delay min -group_path_count 5 -digits 1 >> $::env(RH_REPORT)
# worst setup slack between flops alone, since the port budgets of a unit run are only estimates
set internal [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1]
set report [open $::env(RH_REPORT) a]
if {[llength $internal] > 0} {
  puts $report [format "flop to flop worst slack max %.1f" [get_property [lindex $internal 0] slack]]
} else {
  puts $report "flop to flop worst slack max none"
}
close $report
report_tns -digits 1 >> $::env(RH_REPORT)
report_worst_slack -max -digits 1 >> $::env(RH_REPORT)
report_worst_slack -min -digits 1 >> $::env(RH_REPORT)
