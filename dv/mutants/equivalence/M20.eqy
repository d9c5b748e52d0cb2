# M20 equivalence proof
#
# The extra pass of pmd_list_llr's reset loop writes slot_start, slot_last and
# slot_valid at index LANES, past the end of each array, and an out-of-range write
# changes nothing. The proof runs at NR = 2, NT_MAX = 2 and RE_INTERVAL = 4, which
# gives the handset's two lanes. The loop bound and the arrays are sized by LANES
# alone, so the extra pass misses the arrays at every size.

[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --allow-hierarchical-const -G NR=2 -G NT_MAX=2 --dir-prefix gold/ -f gold/rtl/pmd_core.f gold/dv/tests/unit/pmd_list_llr_tb.sv --top pmd_list_llr_tb

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --allow-hierarchical-const -G NR=2 -G NT_MAX=2 --dir-prefix gate/ -f gate/rtl/pmd_core.f gate/dv/tests/unit/pmd_list_llr_tb.sv --top pmd_list_llr_tb

[script]
prep -flatten -top pmd_list_llr_tb
memory_map
opt_expr
opt_clean
rename -hide w:* i:* %d o:* %d t:*dff* %co:+[Q] w:* %i %d

# Prove each net in one partition. The context tables prove faster entry by entry.
[collect *]
group /(.*)/ \1

[strategy sby]
use sby
engine abc pdr
