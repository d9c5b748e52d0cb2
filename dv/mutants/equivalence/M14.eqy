# M14 equivalence proof
#
# pmd_mve loads its result tag in more cycles, but out.valid is registered from the
# same condition that the original design loads the tag on, so in every cycle with
# out.valid the tag is the same. Both detectors sample the tag only with out.valid,
# and pmd_mve_seen shows the tag only then. The proof runs at NR = 2 and NT_MAX = 2.
# The tag register, its load condition and out.valid have the same form at every
# array size, and NR and NT_MAX only widen the data path next to them. The filter
# store is untouched and stays a black box.

[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --keep-hierarchy -G NR=2 -G NT_MAX=2 --dir-prefix gold/ -f gold/rtl/pmd_core.f gold/dv/tests/unit/pmd_mve_tb.sv gold/dv/mutants/equivalence/pmd_mve_seen.sv --top pmd_mve_seen

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --keep-hierarchy -G NR=2 -G NT_MAX=2 --dir-prefix gate/ -f gate/rtl/pmd_core.f gate/dv/tests/unit/pmd_mve_tb.sv gate/dv/mutants/equivalence/pmd_mve_seen.sv --top pmd_mve_seen

[script]
blackbox pmd_ram_1r1w*
prep -flatten -top pmd_mve_seen
memory_map
opt_expr
opt_clean
rename -hide w:* i:* %d o:* %d t:*dff* %co:+[Q] w:* %i %d t:pmd_* %x w:* %i %d

# Start with out.valid low, the state that every reset leaves
setattr -set init 1'0 w:u_tb.dut.out.valid

# Keep the tag register and out.valid inside the partition of the shown tag
[match *]
gold-nomatch u_tb.dut.out.valid
gate-nomatch u_tb.dut.out.valid
gold-nomatch u_tb.dut.out.tag
gate-nomatch u_tb.dut.out.tag

[partition *]
sticky out_seen

# Prove each net, and each array, in one partition
[collect *]
group /(.*)/ \1
group /(.*?)(\[\d+\])+/ /\1(\[\d+\])+/

[strategy sby]
use sby
engine abc pdr
