[tasks]
order
count
cover

[options]
order: mode bmc
order: depth 10
count: mode bmc
count: depth 9
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
order: read_slang -D NODE_ORDER_ONLY rh_pkg.sv rh_gated_reg.sv rh_mtree_select.sv rh_mtree_network.sv rh_fifo.sv rh_fifo_gated.sv rh_mtree_window.sv rh_mtree_node.sv rh_mtree_node_untied_harness.sv --top rh_mtree_node_untied_harness
count: read_slang -D NODE_COUNT_ONLY rh_pkg.sv rh_gated_reg.sv rh_mtree_select.sv rh_mtree_network.sv rh_fifo.sv rh_fifo_gated.sv rh_mtree_window.sv rh_mtree_node.sv rh_mtree_node_untied_harness.sv --top rh_mtree_node_untied_harness
cover: read_slang rh_pkg.sv rh_gated_reg.sv rh_mtree_select.sv rh_mtree_network.sv rh_fifo.sv rh_fifo_gated.sv rh_mtree_window.sv rh_mtree_node.sv rh_mtree_node_untied_harness.sv --top rh_mtree_node_untied_harness
prep -top rh_mtree_node_untied_harness
memory_map
opt -fast

[files]
../../rtl/common/rh_pkg.sv
../../rtl/common/rh_gated_reg.sv
../../rtl/mtree/rh_mtree_select.sv
../../rtl/mtree/rh_mtree_network.sv
../../rtl/common/rh_fifo.sv
../../rtl/common/rh_fifo_gated.sv
../../rtl/mtree/rh_mtree_window.sv
../../rtl/mtree/rh_mtree_node.sv
../node/rh_mtree_node_stimulus.svh
rh_mtree_node_untied_harness.sv
