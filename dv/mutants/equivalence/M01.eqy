# M01 equivalence proof
#
# The extra pass of each level of pmd_rinv's minimum tree writes entry NT_MAX >> level,
# which only the extra pass of the next level reads. Entry 0 of the last level, the
# only one that leaves the tree, never depends on it. The proof runs pmd_rinv at
# NR = 2 and NT_MAX = 4, which gives a tree of two levels, so an extra entry is both
# written and read again. The tree does not depend on NR, and a larger NT_MAX only
# adds levels of the same form. The submodules are untouched and stay black boxes.

[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --keep-hierarchy -G NR=2 -G NT_MAX=4 --dir-prefix gold/ -f gold/rtl/pmd_core.f gold/dv/tests/unit/pmd_rinv_tb.sv --top pmd_rinv_tb

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --keep-hierarchy -G NR=2 -G NT_MAX=4 --dir-prefix gate/ -f gate/rtl/pmd_core.f gate/dv/tests/unit/pmd_rinv_tb.sv --top pmd_rinv_tb

[script]
blackbox pmd_recip* pmd_rinv_backsub* pmd_rinv_filter* pmd_rinv_scale*
prep -top pmd_rinv_tb
memory_map
opt_expr
opt_clean
rename -hide w:* i:* %d o:* %d t:*dff* %co:+[Q] w:* %i %d t:pmd_* %x w:* %i %d

# Leave the mutated tree unmatched, so that only its readers are compared
[match *]
gold-nomatch min_tree
gate-nomatch min_tree

# Prove each net, and each array, in one partition
[collect *]
group /(.*)/ \1
group /(.*?)(\[\d+\])+/ /\1(\[\d+\])+/

[strategy sby]
use sby
engine abc pdr
