set params [split $::env(RH_ELAB_PARAMS)]
set top $::env(RH_ELAB_TOP)
set rtl_f $::env(RH_RTL_F)

# the default build is checked module by module, because its flattened check takes far too long;
# loops across module boundaries are found in the flattened small build, which has the same structure
if {$::env(RH_ELAB_FLATTEN) eq "1"} {
  yosys read_slang -D SYNTHESIS -f $rtl_f --top $top {*}$params
} else {
  yosys read_slang -D SYNTHESIS --keep-hierarchy -f $rtl_f --top $top {*}$params
}
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# latches are never intended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
yosys check -assert
