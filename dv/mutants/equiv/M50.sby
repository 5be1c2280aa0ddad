# the root context has two word registers per slot and the others one, so both are built
[tasks]
registers1
registers2

[options]
mode prove

[engines]
abc pdr

# opt merges the registers that the two copies compute alike, which keeps the problem small
[script]
registers1: read_slang -D SYNTHESIS -D DEAD_WHILE_BUSY -G Registers=1 rh_pkg.sv rh_gated_reg.sv original.sv mutant.sv rh_tiebreak_context_miter.sv --top rh_tiebreak_context_miter
registers2: read_slang -D SYNTHESIS -D DEAD_WHILE_BUSY -G Registers=2 rh_pkg.sv rh_gated_reg.sv original.sv mutant.sv rh_tiebreak_context_miter.sv --top rh_tiebreak_context_miter
prep -top rh_tiebreak_context_miter
flatten
opt

[files]
@repo@/rtl/common/rh_pkg.sv
@repo@/rtl/common/rh_gated_reg.sv
original.sv
mutant.sv
@repo@/dv/mutants/equiv/rh_tiebreak_context_miter.sv
