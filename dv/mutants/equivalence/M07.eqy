# M07 is equivalent: done_valid[0] of pmd_qrd_step has no reader

# Submodule files are untouched by the mutant, so each stays a black box
[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --keep-hierarchy --dir-prefix gold/ -f gold/rtl/pmd_hs.f --top pmd_qrd_step

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --keep-hierarchy --dir-prefix gate/ -f gate/rtl/pmd_hs.f --top pmd_qrd_step

[script]
blackbox pmd_cordic* pmd_qrd_level* pmd_qrd_phase* pmd_qrd_pivot* pmd_ram_1r1w*
prep -top pmd_qrd_step
memory_map
opt_clean

# Leave the mutated wire unmatched, so that only its readers are compared
[match *]
gold-nomatch done_valid
gate-nomatch done_valid

# Use sby, because the sat strategy passed a known non-equivalent sequential partition
[strategy sby]
use sby
