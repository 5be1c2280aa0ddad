rtl/common/rh_axi_guard.sv
rtl/common/rh_axi_grant.sv
rtl/common/rh_axi_rd_mux.sv
rtl/common/rh_axi_wr_mux.sv
