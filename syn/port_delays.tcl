# Port delays of a unit against core_clock. With a reference pin the ports launch and capture at
# the clock arrival on that pin at each corner, and without one at the clock edge itself.
proc rh_port_delays { reference } {
  set period [get_property [get_clocks core_clock] period]
  set options {}
  if { $reference ne "" } {
    set options [list -reference_pin [get_pins $reference]]
  }
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  foreach {check delay} [list max [expr {$period * 0.3}] min 50] {
    set_input_delay -$check $delay -clock core_clock {*}$options $inputs
    set_output_delay -$check $delay -clock core_clock {*}$options $outputs
  }
}

# sink of the smallest tree latency at one corner, from the min column of the latency report
proc rh_earliest_sink { corner } {
  sta::redirect_string_begin
  report_clock_latency -clocks core_clock -scenes $corner
  set report [sta::redirect_string_end]
  foreach line [split $report "\n"] {
    if { [regexp {^\s*-?[0-9.]+$} [string range $line 0 6]]
      && [regexp {network latency (\S+)$} $line -> pin] } {
      return $pin
    }
  }
  error "rh_earliest_sink: no sink latency of core_clock at $corner"
}

# pins of the tree from one sink back to the net of the clock port
proc rh_clock_path { sink } {
  set path [list $sink]
  set pin [get_pins $sink]
  while { 1 } {
    set drivers [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction==output"]
    if { [llength $drivers] != 1 } {
      return $path
    }
    lappend path [get_full_name $drivers]
    set pin {}
    foreach input [get_pins -of_objects [get_cells -of_objects $drivers] -filter "direction==input"] {
      if { [llength [get_property $input clocks]] > 0 } {
        set pin $input
      }
    }
    if { $pin eq {} } {
      return $path
    }
    lappend path [get_full_name $pin]
  }
}

# Reference pin on a built tree: the earliest sink, if it is the same at every corner, and
# otherwise the last pin of the tree that feeds the earliest sink of every corner, so that at no
# corner do the ports launch later than the earliest sink. An empty result is the clock edge.
proc rh_port_reference { } {
  set sinks [lsort -unique [lmap corner $::env(CORNERS) {rh_earliest_sink $corner}]]
  set common [rh_clock_path [lindex $sinks 0]]
  foreach sink [lrange $sinks 1 end] {
    set path [rh_clock_path $sink]
    set common [lmap pin $common {expr {$pin in $path ? $pin : [continue]}}]
  }
  return [lindex $common 0]
}
