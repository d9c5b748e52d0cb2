# M34 equivalence proof
#
# The shifted operand of sigma_entry is a zero-extended, unsigned vector, and a left
# shift fills with zeros whether it is written <<< or <<, so the two lines are the
# same at every width. The proof runs pmd_qrd_step at NR = 2, NT_MAX = 2 and
# STEP = 0. QR_WORK_W and QR_WORK_FRAC come from the package and do not change
# with the array size. The submodules are untouched and stay black boxes.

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

# Prove each net, and each array, in one partition
[collect *]
group /(.*)/ \1
group /(.*?)(\[\d+\])+/ /\1(\[\d+\])+/

[strategy sby]
use sby
engine abc pdr
