set libs [glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*]
lappend libs {*}[glob -nocomplain $::env(RH_PLATFORM)/lib/NLDM/fakeram*.lib \
  $::env(RH_PLATFORM)/lib/NLDM/fakeregfile*.lib]
foreach lib $libs {
  read_liberty $lib
}
read_verilog $::env(RH_NETLIST)
link_design $::env(RH_TOP)

# the clock alone, because the uncertainty and the port delays apply where the model is used
create_clock -name core_clock -period 2500 [get_ports clk_i]
# The reset is left out of the model, because the linked block is timed without recovery and
# removal checks (sta.tcl). Every unit layout checks them on its own reset input.
set_false_path -from [get_ports rst_ni]
write_timing_model -library_name $::env(RH_TOP)_model $::env(RH_MODEL)
