+incdir+rtl/common
rtl/common/rh_pkg.sv
rtl/common/rh_reset_sync.sv
rtl/common/rh_fifo.sv
rtl/common/rh_fifo_ram.sv
rtl/common/rh_skid.sv
rtl/common/rh_rr_arb.sv
rtl/common/rh_quiet_track.sv
rtl/common/rh_gated_reg.sv
rtl/common/rh_fifo_gated.sv
rtl/common/rh_ram_1r1w.sv
rtl/common/rh_ram_1p.sv
rtl/common/rh_axi_guard.sv
rtl/common/rh_axi_grant.sv
rtl/common/rh_axi_rd_mux.sv
rtl/common/rh_axi_wr_mux.sv
rtl/host/rh_host_regs.sv
rtl/host/rh_host_ring.sv
rtl/host/rh_host_cpl.sv
rtl/host/rh_host.sv
rtl/jobseq/rh_jobseq_mul.sv
rtl/jobseq/rh_jobseq_check.sv
rtl/jobseq/rh_jobseq_plan.sv
rtl/jobseq/rh_jobseq_dispatch.sv
rtl/jobseq/rh_jobseq_report.sv
rtl/jobseq/rh_jobseq.sv
rtl/extract/rh_extract_pkg.sv
rtl/extract/rh_extract_req.sv
rtl/extract/rh_extract_beat.sv
rtl/extract/rh_extract_span.sv
rtl/extract/rh_extract_key.sv
rtl/extract/rh_extract.sv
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
rtl/mtree/rh_mtree_select.sv
rtl/mtree/rh_mtree_network.sv
rtl/mtree/rh_mtree_window.sv
rtl/mtree/rh_mtree_node.sv
rtl/mtree/rh_mtree.sv
rtl/tiebreak/rh_tiebreak_arb.sv
rtl/tiebreak/rh_tiebreak_context.sv
rtl/tiebreak/rh_tiebreak_compare.sv
rtl/tiebreak/rh_tiebreak_engine.sv
rtl/tiebreak/rh_tiebreak_port.sv
rtl/tiebreak/rh_tiebreak.sv
rtl/write/rh_write_pack.sv
rtl/write/rh_write_read.sv
rtl/write/rh_write.sv
rtl/check/rh_check.sv
rtl/gather/rh_gather_index.sv
rtl/gather/rh_gather_addr.sv
rtl/gather/rh_gather_rob.sv
rtl/gather/rh_gather_align.sv
rtl/gather/rh_gather_write.sv
rtl/gather/rh_gather.sv
rtl/top/rh_top.sv
rtl/top/rh_top_flat.sv
