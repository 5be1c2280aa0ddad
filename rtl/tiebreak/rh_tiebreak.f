rtl/common/rh_pkg.sv
rtl/common/rh_rr_arb.sv
rtl/common/rh_quiet_track.sv
rtl/common/rh_gated_reg.sv
rtl/tiebreak/rh_tiebreak_arb.sv
rtl/tiebreak/rh_tiebreak_context.sv
rtl/tiebreak/rh_tiebreak_compare.sv
rtl/tiebreak/rh_tiebreak_engine.sv
rtl/tiebreak/rh_tiebreak_port.sv
rtl/tiebreak/rh_tiebreak.sv
