`verilator_config
// the shared package serves every unit, so each unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rh_pkg.sv"
// the types that follow the configuration sit in a class inside the unit package, named apart from it
lint_off -rule DECLFILENAME -file "*rtl/fetch/rh_fetch_pkg.sv" -match "*CLASS name*"
