rtl/host/rh_host_regs.sv
rtl/host/rh_host_ring.sv
rtl/host/rh_host_cpl.sv
rtl/host/rh_host.sv
