rtl/common/rh_pkg.sv
rtl/common/rh_quiet_track.sv
rtl/check/rh_check.sv
