# one clock at 400 MHz; ASAP7 libraries work in picoseconds
set clk_period 2500
set io_max [expr {$clk_period * 0.3}]
set io_min 50

create_clock -name core_clock -period $clk_period [get_ports clk_i]

# in the block the ports face flops of other units on the same tree, so they are timed against a
# virtual clock late by the tree's insertion delay, taken no larger than the smallest insertion
# delay at BC in a unit's routed layout (91 ps in rh_check, checked by pnr_report.py)
set tree_latency 80
create_clock -name port_clock -period $clk_period

# source latency, because the flow drops the ideal latency of a virtual clock once clocks propagate
set_clock_latency -source $tree_latency [get_clocks port_clock]
set_clock_latency $tree_latency [get_clocks core_clock]
set_clock_uncertainty 50 [get_clocks {core_clock port_clock}]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock port_clock $inputs
set_input_delay -min $io_min -clock port_clock $inputs
set_output_delay -max $io_max -clock port_clock [all_outputs]
set_output_delay -min $io_min -clock port_clock [all_outputs]

# the reset is asynchronous into every flop and released synchronously inside the block
set_false_path -from [get_ports rst_ni]
