# one clock at 400 MHz; ASAP7 libraries work in picoseconds
set clk_period 2500
set io_max [expr {$clk_period * 0.3}]
set io_min 50

create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# the reset is asynchronous into every flop and released synchronously inside the block
set_false_path -from [get_ports rst_ni]
