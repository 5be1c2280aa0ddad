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

# Ports of a part run are wires inside its unit, so their maximum delays come from the unit's
# netlist (make part-budget-<unit>): the worst arrival at the part's input pins from the unit's
# flops, and the worst delay from its output pins to the unit's flops. A row of kind "unit" gives
# that figure, and the run takes it with rh_part_allowance added for the wires and buffers that
# placement adds in the unit around the part. A row of kind "port" is a pin wired straight to a
# port of the unit and takes the unit's own budget of that port as it is. A port with no row keeps
# the half-cycle split. The figures are those of the unit's netlist on 879ca43.
set ::rh_part_allowance 150
set ::rh_part_ports {
  {rh_tiebreak_engine input context_ready_i unit 526.6}
  {rh_tiebreak_engine input context_first_i unit 124.7}
  {rh_tiebreak_engine input context_level_i unit 128.0}
  {rh_tiebreak_engine input context_word_i unit 99.4}
  {rh_tiebreak_engine input context_byte_enable_i unit 394.7}
  {rh_tiebreak_engine input context_end_word_i unit 105.4}
  {rh_tiebreak_engine input context_finish_i unit 481.8}
  {rh_tiebreak_engine input context_dead_i unit 243.4}
  {rh_tiebreak_engine input context_hdr_i unit 106.5}
  {rh_tiebreak_engine input context_valid_i unit 115.4}
  {rh_tiebreak_engine input context_less_i unit 134.2}
  {rh_tiebreak_engine input context_tied_i unit 101.9}
  {rh_tiebreak_engine output context_compare_o unit 433.8}
  {rh_tiebreak_engine output low_half_o unit 429.5}
  {rh_tiebreak_engine output end_equal_o unit 341.4}
  {rh_tiebreak_engine output differ_o unit 164.3}
  {rh_tiebreak_engine output less_o unit 131.5}
  {rh_tiebreak_engine output busy_o unit 333.4}
  {rh_tiebreak_engine output busy_slot_o unit 328.5}
  {rh_tiebreak_engine input kill_valid_i port 900}
  {rh_tiebreak_engine input kill_slot_i port 900}
  {rh_tiebreak_engine output rsp_valid_o port 1175}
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

  foreach row $::rh_part_ports {
    lassign $row part direction port kind figure
    if { $design eq $part } {
      set delay [expr {$kind eq "unit" ? $figure + $::rh_part_allowance : $figure}]
      set_${direction}_delay -max $delay -clock core_clock {*}$options [get_ports $port]
    }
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
