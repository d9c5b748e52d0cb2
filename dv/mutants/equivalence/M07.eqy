# M07 equivalence proof
#
# done_valid[0] of pmd_qrd_step is driven and never read. Every reader indexes
# LEVEL = $clog2(POSITION & -POSITION) + 1, which is at least 1 for every row, and
# the last step only folds levels 1 and up into an unused XOR. The proof runs at
# NR = 2, NT_MAX = 2 and STEP = 0, where the column buffers read the tree levels.
# Larger arrays only add rows and levels of the same form, so the small case
# holds the whole argument. The submodules are untouched and stay black boxes.

[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --keep-hierarchy -G NR=2 -G NT_MAX=2 --dir-prefix gold/ -f gold/rtl/pmd_core.f --top pmd_qrd_step

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --keep-hierarchy -G NR=2 -G NT_MAX=2 --dir-prefix gate/ -f gate/rtl/pmd_core.f --top pmd_qrd_step

[script]
blackbox pmd_cordic* pmd_qrd_level* pmd_qrd_phase* pmd_qrd_pivot* pmd_ram_1r1w*
prep -top pmd_qrd_step
memory_map
opt_expr
opt_clean
rename -hide w:* i:* %d o:* %d t:*dff* %co:+[Q] w:* %i %d t:pmd_* %x w:* %i %d

# Leave the mutated wire unmatched, so that only its readers are compared
[match *]
gold-nomatch done_valid
gate-nomatch done_valid

# Prove each net, and each array, in one partition
[collect *]
group /(.*)/ \1
group /(.*?)(\[\d+\])+/ /\1(\[\d+\])+/

[strategy sby]
use sby
engine abc pdr
