rtl/common/rh_pkg.sv
rtl/check/rh_check.sv
