# M01 is equivalent: the extra pair at each level of pmd_rinv's minimum tree has no reader

# Submodule files are untouched by the mutant, so each stays a black box
[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --keep-hierarchy --dir-prefix gold/ -f gold/rtl/pmd_hs.f gold/dv/tests/unit/pmd_rinv_tb.sv --top pmd_rinv_tb

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --keep-hierarchy --dir-prefix gate/ -f gate/rtl/pmd_hs.f gate/dv/tests/unit/pmd_rinv_tb.sv --top pmd_rinv_tb

[script]
blackbox pmd_recip* pmd_rinv_backsub* pmd_rinv_filter* pmd_rinv_scale*
prep -top pmd_rinv_tb
memory_map
opt_clean

# Name only ports, registers and box pins, to keep the partitions few
rename -hide w:* i:* %d o:* %d t:*dff* %co:+[Q] w:* %i %d t:pmd_* %x w:* %i %d

# Leave the mutated tree unmatched, so that only its readers are compared
[match *]
gold-nomatch min_tree
gate-nomatch min_tree

# Use sby, because the sat strategy passed a known non-equivalent sequential partition
[strategy sby]
use sby
