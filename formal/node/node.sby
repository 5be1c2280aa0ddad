[tasks]
order
select
count
network
cover
induct

[options]
order: mode bmc
order: depth 7
select: mode bmc
select: depth 7
count: mode bmc
count: depth 7
network: mode prove
network: depth 5
cover: mode cover
cover: depth 20
induct: mode prove
induct: depth 8

[engines]
smtbmc yices

[script]
order: read_slang -D NODE_ORDER rh_pkg.sv rh_gated_reg.sv rh_mtree_select.sv rh_mtree_network.sv rh_fifo.sv rh_fifo_gated.sv rh_mtree_window.sv rh_mtree_node.sv rh_mtree_tie_model.sv rh_mtree_node_harness.sv --top rh_mtree_node_harness
induct: read_slang -D NODE_ORDER -D NODE_SELECT -D NODE_COUNT -D NODE_INDUCT rh_pkg.sv rh_gated_reg.sv rh_mtree_select.sv rh_mtree_network.sv rh_fifo.sv rh_fifo_gated.sv rh_mtree_window.sv rh_mtree_node.sv rh_mtree_tie_model.sv rh_mtree_node_harness.sv --top rh_mtree_node_harness
select: read_slang -D NODE_SELECT rh_pkg.sv rh_gated_reg.sv rh_mtree_select.sv rh_mtree_network.sv rh_fifo.sv rh_fifo_gated.sv rh_mtree_window.sv rh_mtree_node.sv rh_mtree_tie_model.sv rh_mtree_node_harness.sv --top rh_mtree_node_harness
count: read_slang -D NODE_COUNT rh_pkg.sv rh_gated_reg.sv rh_mtree_select.sv rh_mtree_network.sv rh_fifo.sv rh_fifo_gated.sv rh_mtree_window.sv rh_mtree_node.sv rh_mtree_tie_model.sv rh_mtree_node_harness.sv --top rh_mtree_node_harness
network: read_slang rh_pkg.sv rh_mtree_network.sv rh_mtree_network_harness.sv --top rh_mtree_network_harness
cover: read_slang -D NODE_COVER rh_pkg.sv rh_gated_reg.sv rh_mtree_select.sv rh_mtree_network.sv rh_fifo.sv rh_fifo_gated.sv rh_mtree_window.sv rh_mtree_node.sv rh_mtree_tie_model.sv rh_mtree_node_harness.sv --top rh_mtree_node_harness
network: prep -top rh_mtree_network_harness
order: prep -top rh_mtree_node_harness
select: prep -top rh_mtree_node_harness
count: prep -top rh_mtree_node_harness
induct: prep -top rh_mtree_node_harness
cover: prep -top rh_mtree_node_harness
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
rh_mtree_tie_model.sv
rh_mtree_node_stimulus.svh
rh_mtree_node_harness.sv
rh_mtree_network_harness.sv
