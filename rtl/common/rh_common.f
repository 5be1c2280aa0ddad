rtl/common/rh_reset_sync.sv
rtl/common/rh_fifo.sv
rtl/common/rh_fifo_ram.sv
rtl/common/rh_skid.sv
rtl/common/rh_rr_arb.sv
rtl/common/rh_quiet_track.sv
rtl/common/rh_ram_1r1w.sv
rtl/common/rh_ram_1p.sv
