# port figures of a part inside the netlist of its unit, at the slow corner before placement
set libs [glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*]
set macro_libs [glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/fakeram*.lib \
  $::env(RH_PLATFORM)/lib/NLDM/fakeregfile*.lib]
if {[llength $libs] < 5 || [llength $macro_libs] < 18} {
  puts stderr "part_budget: slow-corner or macro libraries missing"
  exit 1
}
foreach lib [concat $libs $macro_libs] {
  read_liberty $lib
}
read_verilog $::env(RH_NETLIST)
link_design $::env(RH_TOP)
read_sdc $::env(RH_SDC)
set sta_recovery_removal_checks_enabled 0

# Only the unit's own flops launch and capture, so that a pin's figure is the part of the cycle
# that the unit takes around the part. A path from or to a port of the unit is left to the unit's
# own timing, and a pin that only such paths reach is listed as a port pin.
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]

set part $::env(RH_PART)
set cycle [expr {[get_property [get_clocks core_clock] period] - $::rh_clock_uncertainty}]
set instances {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical] && [string match "${part}*" [get_property $cell ref_name]]} {
    lappend instances $cell
  }
}
if {[llength $instances] == 0} {
  puts stderr "part_budget: no instance of $part in $::env(RH_TOP)"
  exit 1
}

proc worst_figure {pin kind} {
  set values {}
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {![string is double -strict $arrival] || ![string is double -strict $slack]
      || abs($arrival) > 1e6 || abs($slack) > 1e6} {
      continue
    }
    lappend values [expr {$kind eq "arrival" ? $arrival : $arrival + $slack}]
  }
  return $values
}

# worst input arrival and worst output delay (the cycle less the required time) per port name
set figures [dict create]
set port_pins [dict create]
set unconstrained [dict create]
foreach instance $instances {
  set prefix [get_full_name $instance]/
  foreach pin [get_pins -of_objects $instance] {
    set direction [get_property $pin direction]
    set name [string range [get_full_name $pin] [string length $prefix] end]
    regsub {\[[0-9]+\]$} $name {} port
    if {$port in {clk_i rst_ni}} {
      continue
    }
    set values {}
    set from_port 0
    if {$direction eq "input"} {
      foreach driver [get_fanin -to $pin -flat -pin_levels 1] {
        if {[get_property $driver is_port]} {
          set from_port 1
        } elseif {[get_property $driver direction] eq "output"} {
          lappend values {*}[worst_figure $driver arrival]
        }
      }
      set figure [expr {[llength $values] ? max(0.0, [tcl::mathfunc::max {*}$values]) : ""}]
    } else {
      foreach load [get_fanout -from $pin -flat -pin_levels 1] {
        if {[get_property $load is_port]} {
          set from_port 1
        } elseif {[get_property $load direction] eq "input"
          && [string first $prefix [get_full_name $load]] != 0} {
          lappend values {*}[worst_figure $load required]
        }
      }
      set figure [expr {[llength $values] ? $cycle - [tcl::mathfunc::min {*}$values] : ""}]
    }
    if {$figure eq ""} {
      dict incr [expr {$from_port ? "port_pins" : "unconstrained"}] "$direction $port"
      continue
    }
    set key "$direction $port"
    if {![dict exists $figures $key] || [lindex [dict get $figures $key] 0] < $figure} {
      dict set figures $key [list $figure [get_full_name $pin]]
    }
  }
}

set report [open $::env(RH_REPORT) w]
puts $report "netlist $::env(RH_NETLIST)"
puts $report "instances [llength $instances] of $part"
foreach key [lsort [dict keys $figures]] {
  lassign $key direction port
  lassign [dict get $figures $key] figure pin
  puts $report [format "part %s %s %s %.1f at %s" $direction $port \
    [expr {$direction eq "input" ? "arrival" : "output_delay"}] $figure $pin]
}
dict for {key count} $port_pins {
  puts $report "part $key unit_port pins $count"
}
dict for {key count} $unconstrained {
  puts $report "part $key unconstrained pins $count"
}
close $report
