# one clock at 400 MHz; ASAP7 libraries work in picoseconds
source [file join $::env(RH_REPO) syn port_delays.tcl]
create_clock -name core_clock -period 2500 [get_ports clk_i]
set_clock_uncertainty $::rh_clock_uncertainty [get_clocks core_clock]

# In the block every port of a unit faces a flop of another unit on the same tree. The ports are
# timed against the clock edge until the tree is built, and then against the clock arrival at the
# earliest sink of the unit's own tree at each corner (cts_repair.tcl and pnr_corners.tcl). The
# reset input is timed like the other inputs, so that recovery and removal are checked.
rh_port_delays {}

# Where rst_ni clears nothing but a reset synchronizer (rh_top_flat), its assertion is asynchronous
# and its release is retimed by the synchronizer, so it is taken out of timing. The synchronized
# reset is then timed from the synchronizer's last flop as an ordinary path.
if { [rh_reset_synchronizer_only rst_ni] } {
  set_false_path -from [get_ports rst_ni]
}
