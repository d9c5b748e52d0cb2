# M20 is equivalent: the extra pass of pmd_list_llr's reset loop writes past the arrays and is dropped

[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --allow-hierarchical-const --dir-prefix gold/ -f gold/rtl/pmd_hs.f gold/dv/tests/unit/pmd_list_llr_tb.sv --top pmd_list_llr_tb

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --allow-hierarchical-const --dir-prefix gate/ -f gate/rtl/pmd_hs.f gate/dv/tests/unit/pmd_list_llr_tb.sv --top pmd_list_llr_tb

[script]
prep -top pmd_list_llr_tb
memory_map
opt_clean

# Name only ports and registers, to keep the partitions few
rename -hide w:* i:* %d o:* %d t:*dff* %co:+[Q] w:* %i %d

# Use sby, because the sat strategy passed a known non-equivalent sequential partition
[strategy sby]
use sby
