rtl/common/rh_pkg.sv
rtl/common/rh_fifo.sv
rtl/common/rh_quiet_track.sv
rtl/common/rh_gated_reg.sv
rtl/common/rh_fifo_gated.sv
rtl/mtree/rh_mtree_select.sv
rtl/mtree/rh_mtree_network.sv
rtl/mtree/rh_mtree_window.sv
rtl/mtree/rh_mtree_node.sv
rtl/mtree/rh_mtree.sv
