rtl/common/rh_pkg.sv
rtl/common/rh_fifo.sv
rtl/common/rh_fifo_ram.sv
rtl/common/rh_quiet_track.sv
rtl/common/rh_ram_1r1w.sv
rtl/write/rh_write_pack.sv
rtl/write/rh_write_read.sv
rtl/write/rh_write.sv
