rtl/common/rh_pkg.sv
rtl/common/rh_fifo.sv
rtl/common/rh_fifo_ram.sv
rtl/common/rh_ram_1r1w.sv
rtl/common/rh_ram_1p.sv
rtl/common/rh_rr_arb.sv
rtl/common/rh_quiet_track.sv
rtl/common/rh_gated_reg.sv
rtl/common/rh_fifo_gated.sv
rtl/rungen/rh_rungen_pkg.sv
rtl/rungen/rh_rungen_cmp_exch.sv
rtl/rungen/rh_rungen_window.sv
rtl/rungen/rh_rungen_node.sv
rtl/rungen/rh_rungen_tree4.sv
rtl/rungen/rh_rungen_sort16.sv
rtl/rungen/rh_rungen_cut.sv
rtl/rungen/rh_rungen_pack.sv
rtl/rungen/rh_rungen_unpack.sv
rtl/rungen/rh_rungen_bank.sv
rtl/rungen/rh_rungen_store.sv
rtl/rungen/rh_rungen_pair.sv
rtl/rungen/rh_rungen_stage.sv
rtl/rungen/rh_rungen_merge.sv
rtl/rungen/rh_rungen_writer.sv
rtl/rungen/rh_rungen_slot_count.sv
rtl/rungen/rh_rungen.sv
