# every register is matched by name and has the same reset value in both copies, so the
# combinational match of their next states and of the outputs covers the sequential behaviour

[gold]
read_slang -D SYNTHESIS @repo@/rtl/common/rh_gated_reg.sv original.sv @repo@/dv/mutants/equiv/rh_fifo_depths.sv --top rh_fifo_depths
prep -top rh_fifo_depths
memory_map

[gate]
read_slang -D SYNTHESIS @repo@/rtl/common/rh_gated_reg.sv mutant.sv @repo@/dv/mutants/equiv/rh_fifo_depths.sv --top rh_fifo_depths
prep -top rh_fifo_depths
memory_map

[strategy sat]
use sat
depth 5
