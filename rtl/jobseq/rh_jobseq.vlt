`verilator_config
// the shared package holds constants for every unit, most of which this unit does not use
lint_off -rule UNUSEDPARAM -file "*rtl/common/rh_pkg.sv"
// package helpers take the whole configuration and read one field of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rh_pkg.sv"
