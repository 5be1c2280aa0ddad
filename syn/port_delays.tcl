# Every boundary between two units is budgeted once: the cycle less the clock uncertainty is split
# in half between the output delay of the driving unit and the input delay of the receiving unit.
# A path from an input port to an output port with no flop between therefore has no time left.
set ::rh_clock_uncertainty 50
set ::rh_port_minimum 50

# Wires of the block that a unit passes on from an input port to an output port with no flop
# between. A row names the driving unit and its port, the receiving unit and its port, and the
# share of the cycle less the uncertainty that the driving side may take, which the receiving run
# takes as its maximum input delay. The driving run takes the rest as its maximum output delay, so
# the two sides of the wire sum to the cycle less the uncertainty.
set ::rh_boundaries {
  {rh_write chk_valid_o rh_check chk_valid_i 900}
  {rh_write chk_slot_o rh_check chk_slot_i 900}
  {rh_check chk_ready_o rh_write chk_ready_i 1550}
  {rh_jobseq kill_valid_o rh_check kill_valid_i 900}
  {rh_jobseq kill_slot_o rh_check kill_slot_i 900}
  {rh_check quiet_valid_o rh_jobseq quiet_valid_i[6] 1550}
  {rh_check quiet_slot_o rh_jobseq {quiet_slot_i[12] quiet_slot_i[13]} 1550}
  {rh_check rpt_valid_o rh_jobseq check_rpt_valid_i 1550}
  {rh_jobseq kill_valid_o rh_write kill_valid_i 900}
  {rh_jobseq kill_slot_o rh_write kill_slot_i 900}
  {rh_write quiet_valid_o rh_jobseq quiet_valid_i[5] 1550}
  {rh_write quiet_slot_o rh_jobseq {quiet_slot_i[10] quiet_slot_i[11]} 1550}
  {rh_fetch granule_credit_o rh_write granule_credit_i 1125}
  {rh_write granule_req_valid_o rh_fetch granule_req_valid_i 1325}
  {rh_jobseq kill_valid_o rh_tiebreak kill_valid_i 900}
  {rh_jobseq kill_slot_o rh_tiebreak kill_slot_i 900}
  {rh_tiebreak tie_rsp_valid_o rh_mtree_node tie_rsp_valid_i 1275}
}

# Port delays of a unit against core_clock. With a reference pin the ports launch and capture at
# the clock arrival on that pin at each corner, and without one at the clock edge itself.
proc rh_port_delays { reference } {
  set period [get_property [get_clocks core_clock] period]
  set cycle [expr {$period - $::rh_clock_uncertainty}]
  set options {}
  if { $reference ne "" } {
    set options [list -reference_pin [get_pins $reference]]
  }
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  foreach {check delay} [list max [expr {$cycle / 2.0}] min $::rh_port_minimum] {
    set_input_delay -$check $delay -clock core_clock {*}$options $inputs
    set_output_delay -$check $delay -clock core_clock {*}$options $outputs
  }

  # an output that drives several listed wires takes the largest of their delays
  set design [current_design]
  set output_delays [dict create]
  foreach row $::rh_boundaries {
    lassign $row driver output receiver input share
    if { $design eq $receiver } {
      set_input_delay -max $share -clock core_clock {*}$options [get_ports $input]
    }
    if { $design eq $driver } {
      set delay [expr {$cycle - $share}]
      if { ![dict exists $output_delays $output] || [dict get $output_delays $output] < $delay } {
        dict set output_delays $output $delay
      }
    }
  }
  dict for {output delay} $output_delays {
    set_output_delay -max $delay -clock core_clock {*}$options [get_ports $output]
  }
}

# True if every flop that the reset port clears takes nothing but constants, the reset and the
# outputs of those same flops, as the stages of a reset synchronizer do.
proc rh_reset_synchronizer_only { port } {
  set reset [get_ports $port]
  set ends [get_fanout -from $reset -endpoints_only -flat]
  if { [llength $ends] == 0 } {
    return 0
  }
  set allowed [dict create [get_full_name $reset] 1]
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      dict set allowed [get_full_name $source] 1
    }
  }
  set inputs {}
  foreach end $ends {
    if { [get_property $end is_port] } {
      return 0
    }
    foreach pin [get_pins -of_objects [get_cells -of_objects $end]] {
      dict set allowed [get_full_name $pin] 1
      if { [get_property $pin direction] eq "input" } {
        lappend inputs $pin
      }
    }
  }
  foreach start [get_fanin -to $inputs -startpoints_only -flat] {
    if { ![dict exists $allowed [get_full_name $start]] } {
      return 0
    }
  }
  return 1
}

# sink of the smallest latency of core_clock at one corner and that latency, from the min column of
# the latency report
proc rh_earliest_sink { corner } {
  sta::redirect_string_begin
  report_clock_latency -clocks core_clock -scenes $corner
  set report [sta::redirect_string_end]
  foreach line [split $report "\n"] {
    if { [regexp {^\s*(-?[0-9.]+)\s+network latency (\S+)$} $line -> latency pin] } {
      return [list $pin $latency]
    }
  }
  error "rh_earliest_sink: no sink latency of core_clock at $corner"
}

# early arrival of the rising clock edge at a pin of the tree, or nothing where the pin sees only
# the inverted edge
proc rh_early_arrival { pin corner } {
  sta::redirect_string_begin
  set failed [catch {report_arrival -scene $corner $pin} message]
  set report [sta::redirect_string_end]
  if { $failed } {
    error "rh_early_arrival: [get_full_name $pin] at $corner: $message"
  }
  foreach line [split $report "\n"] {
    if { [regexp {^\(core_clock \^\) r (-?[0-9.]+):} $line -> arrival] } {
      return $arrival
    }
  }
  return {}
}

# pins of the clock tree between the clock port and the sinks, as objects: the input and output of
# every cell whose one output carries the clock, such as a buffer, an inverter or a clock gate
proc rh_tree_pins { } {
  set pins {}
  set nets [lmap source [get_property [get_clocks core_clock] sources] {
    get_nets [get_full_name $source]
  }]
  while { [llength $nets] > 0 } {
    set next {}
    foreach net $nets {
      foreach load [get_pins -quiet -of_objects $net -filter "direction==input"] {
        set driven [get_pins -quiet -of_objects [get_cells -of_objects $load] \
          -filter "direction==output"]
        if { [llength $driven] != 1 || [llength [get_property $driven clocks]] == 0 } {
          continue
        }
        lappend pins $load $driven
        lappend next {*}[get_nets -quiet -of_objects $driven]
      }
    }
    set nets $next
  }
  return $pins
}

# Reference pin on a built tree: the pin of the tree whose rising clock arrives latest relative to
# the earliest sink at every corner, among those where it arrives no later than the earliest sink
# at any corner. The earliest sinks of the two corners often differ, and a pin shared by both
# paths can be the root of the tree, so every buffer pin is a candidate, not only those paths. An
# empty result is the clock edge.
proc rh_port_reference { } {
  set earliest [dict create]
  set sinks {}
  foreach corner $::env(CORNERS) {
    lassign [rh_earliest_sink $corner] sink latency
    dict set earliest $corner $latency
    lappend sinks [get_pins $sink]
  }
  set best {}
  set best_share 0.0
  foreach pin [concat $sinks [rh_tree_pins]] {
    set share 1.0
    foreach corner $::env(CORNERS) {
      set arrival [rh_early_arrival $pin $corner]
      set limit [dict get $earliest $corner]
      if { $arrival eq {} || $arrival > $limit || $limit <= 0.0 } {
        set share -1.0
        break
      }
      set share [expr {min($share, $arrival / $limit)}]
    }
    if { $share > $best_share } {
      set best $pin
      set best_share $share
    }
  }
  return [expr {$best eq {} ? {} : [get_full_name $best]}]
}
