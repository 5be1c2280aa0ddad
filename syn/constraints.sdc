# one clock at 400 MHz; ASAP7 libraries work in picoseconds
create_clock -name core_clock -period 2500 [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# In the block every port of a unit faces a flop of another unit on the same tree. The ports are
# timed against the clock edge until the tree is built, and then against the clock arrival at the
# earliest sink of the unit's own tree at each corner (cts_repair.tcl and pnr_corners.tcl).
source [file join $::env(RH_REPO) syn port_delays.tcl]
rh_port_delays {}

# the reset is asynchronous into every flop and released synchronously inside the block
set_false_path -from [get_ports rst_ni]
