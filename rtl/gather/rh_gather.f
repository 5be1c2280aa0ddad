rtl/gather/rh_gather_index.sv
rtl/gather/rh_gather_addr.sv
rtl/gather/rh_gather_rob.sv
rtl/gather/rh_gather_align.sv
rtl/gather/rh_gather_write.sv
rtl/gather/rh_gather.sv
