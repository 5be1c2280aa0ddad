`verilator_config
// the shared package serves every unit, and this build uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rh_pkg.sv"
