# M28 equivalence proof
#
# The extra pass of pmd_lmmse_llr's scale loop writes s8_product at bit index
# AXIS_BITS_MAX, past the end of the array, and an out-of-range write changes
# nothing. The proof runs at NR = 2 and NT_MAX = 2. AXIS_BITS_MAX comes from the
# package, so the loop and the array it misses are the same at every array size.

[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --allow-hierarchical-const -G NR=2 -G NT_MAX=2 --dir-prefix gold/ -f gold/rtl/pmd_core.f gold/dv/tests/unit/pmd_lmmse_llr_tb.sv --top pmd_lmmse_llr_tb

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --allow-hierarchical-const -G NR=2 -G NT_MAX=2 --dir-prefix gate/ -f gate/rtl/pmd_core.f gate/dv/tests/unit/pmd_lmmse_llr_tb.sv --top pmd_lmmse_llr_tb

[script]
prep -flatten -top pmd_lmmse_llr_tb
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
