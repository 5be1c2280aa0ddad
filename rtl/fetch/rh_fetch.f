rtl/common/rh_pkg.sv
rtl/common/rh_fifo.sv
rtl/common/rh_gated_reg.sv
rtl/common/rh_quiet_track.sv
rtl/common/rh_ram_1r1w.sv
rtl/fetch/rh_fetch_pkg.sv
rtl/fetch/rh_fetch_sched.sv
rtl/fetch/rh_fetch_decode.sv
rtl/fetch/rh_fetch_bank.sv
rtl/fetch/rh_fetch_leaf_output.sv
rtl/fetch/rh_fetch_leaf_runs.sv
rtl/fetch/rh_fetch_leaf.sv
rtl/fetch/rh_fetch_word_port.sv
rtl/fetch/rh_fetch_granule_port.sv
rtl/fetch/rh_fetch_granule_grant.sv
rtl/fetch/rh_fetch_dispatch.sv
rtl/fetch/rh_fetch_groups.sv
rtl/fetch/rh_fetch.sv
