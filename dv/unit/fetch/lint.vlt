`verilator_config
// the shared package serves every unit, so each unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rh_pkg.sv"
