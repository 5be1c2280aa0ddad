# slow-corner timing of a synthesized netlist, before placement
set libs [glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*]
set macro_libs [glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/fakeram*.lib \
  $::env(RH_PLATFORM)/lib/NLDM/fakeregfile*.lib]
if {[llength $libs] < 5 || [llength $macro_libs] < 18} {
  puts stderr "sta: slow-corner or macro libraries missing"
  exit 1
}
lappend libs {*}$macro_libs
lappend libs {*}$::env(RH_MODELS)
foreach lib $libs {
  read_liberty $lib
}

foreach netlist $::env(RH_NETLIST) {
  read_verilog $netlist
}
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
set parent_macros [dict create]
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
  if {![regexp {^(u_top/(?:[^/\\]|\\.)*)/} [get_full_name $cell] -> parent]} {
    regexp {^((?:[^/\\]|\\.)*)/} [get_full_name $cell] -> parent
  }
  dict incr parent_cells $parent
  dict incr parent_flops $parent $flop
  dict incr parent_macros $parent 0
  if {[regexp {^fake[a-z]*7?_(\d+)x(\d+)} $ref -> words width]} {
    dict incr parent_macros $parent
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
# leaf cells under each instance of the top module, or of u_top where the block is whole
foreach parent [lsort [dict keys $parent_cells]] {
  puts $report [format "instance %s cells %d flops %d macros %d" $parent \
    [dict get $parent_cells $parent] [dict get $parent_flops $parent] [dict get $parent_macros $parent]]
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

# Paths from an input port to an output port with no flop between. Under the half-cycle port budgets
# they have no time at all, so every output that has one is listed with its worst slack and every
# input port that reaches it.
set through [find_timing_paths -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
  -group_path_count 100000 -endpoint_path_count 1]
set report [open $::env(RH_REPORT) a]
puts $report "port to port paths [llength $through]"
foreach path $through {
  set end [get_property $path endpoint]
  set starts {}
  foreach start [get_fanin -to $end -startpoints_only -flat] {
    if {[get_property $start is_port] && [get_property $start direction] eq "input"} {
      lappend starts [get_full_name $start]
    }
  }
  puts $report [format "port to port slack %.1f to %s from %s" [get_property $path slack] \
    [get_full_name $end] [join [lsort -dictionary $starts] " "]]
}
close $report
report_tns -digits 1 >> $::env(RH_REPORT)
report_worst_slack -max -digits 1 >> $::env(RH_REPORT)
report_worst_slack -min -digits 1 >> $::env(RH_REPORT)

# Paths between units, where the netlist holds the top level. A unit is a kept instance below
# u_top or a merge node, either a netlist or a unit's timing model. A path is counted for the unit
# where it starts and the unit where it ends. The worst path of each endpoint is taken among those
# through a unit port, so a worse path inside a unit to the same endpoint does not hide it.
set units {}
foreach cell [concat [get_cells -quiet u_top/*] [get_cells -quiet u_top/u_mtree/*u_node]] {
  if {[get_property $cell is_hierarchical] || [string match rh_* [get_property $cell ref_name]]} {
    lappend units [get_full_name $cell]
  }
}
if {[llength $units] == 0} {
  exit
}

proc unit_of {pin units} {
  set name [get_full_name $pin]
  if {[string first / $name] < 0} {
    return "(port)"
  }
  set found "(glue)"
  set length 0
  foreach unit $units {
    if {[string first $unit/ $name] == 0 && [string length $unit] > $length} {
      set found $unit
      set length [string length $unit]
    }
  }
  return $found
}

# worst crossing path of each endpoint, then the worst of each pair of units
set limit 5000
set endpoints [dict create]
foreach direction {output input} {
  set ports {}
  foreach unit $units {
    lappend ports {*}[get_pins -quiet -of_objects [get_cells $unit] -filter "direction == $direction"]
  }
  set paths [find_timing_paths -path_delay max -through $ports -group_path_count $limit \
    -endpoint_path_count 1]
  if {[llength $paths] >= $limit} {
    set report [open $::env(RH_REPORT) a]
    puts $report [format "crossing paths through unit %ss cut at %d endpoints, slack %.1f" \
      $direction $limit [get_property [lindex $paths end] slack]]
    close $report
  }
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    set slack [get_property $path slack]
    if {![dict exists $endpoints $end] || $slack < [lindex [dict get $endpoints $end] 0]} {
      dict set endpoints $end [list $slack [get_property $path startpoint] \
        [get_property $path endpoint]]
    }
  }
}

set crossings [dict create]
dict for {end value} $endpoints {
  lassign $value slack start_pin end_pin
  set key [list [unit_of $start_pin $units] [unit_of $end_pin $units]]
  set failing [expr {$slack < 0}]
  if {[dict exists $crossings $key]} {
    incr failing [lindex [dict get $crossings $key] 3]
    if {$slack >= [lindex [dict get $crossings $key] 0]} {
      dict set crossings $key [lreplace [dict get $crossings $key] 3 3 $failing]
      continue
    }
  }
  dict set crossings $key [list $slack [get_full_name $start_pin] $end $failing]
}

# failing endpoints by the unit that holds them
set failing_units [dict create]
foreach path [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1] {
  set unit [unit_of [get_property $path endpoint] $units]
  set slack [get_property $path slack]
  if {[dict exists $failing_units $unit]} {
    lassign [dict get $failing_units $unit] count worst
    dict set failing_units $unit [list [expr {$count + 1}] [expr {min($worst, $slack)}]]
  } else {
    dict set failing_units $unit [list 1 $slack]
  }
}

set report [open $::env(RH_REPORT) a]
dict for {unit value} $failing_units {
  puts $report [format "failing in %s endpoints %d worst %.1f" $unit {*}$value]
}
puts $report "units [llength $units]"
set rows {}
dict for {key value} $crossings {
  lappend rows [concat $key $value]
}
foreach row [lsort -real -index 2 $rows] {
  lassign $row from to slack start end failing
  puts $report [format "crossing %s -> %s slack %.1f failing_endpoints %d from %s to %s" $from $to \
    $slack $failing $start $end]
}
close $report

# the worst path of every failing pair in full
proc pin_or_port {name} {
  if {[string first / $name] < 0} {
    return [get_ports $name]
  }
  return [get_pins $name]
}

foreach row [lsort -real -index 2 $rows] {
  lassign $row from to slack start end
  if {$slack < 0} {
    report_checks -path_delay max -from [pin_or_port $start] -to [pin_or_port $end] \
      -fields {fanout} -digits 1 >> $::env(RH_REPORT)
  }
}
