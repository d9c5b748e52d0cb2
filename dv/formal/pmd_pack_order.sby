# RE order and group completeness of pmd_pack_drain in the handset build:
# k-induction, depth 2. The drain runs at its own sizes (32 contexts, a
# 64-entry reorder buffer, groups of 1 to 48 REs of 1 to 24 bytes). The rest
# of the packer and the RE issue are modeled in the harness, each with at
# least the behaviour of the real unit. The group table is written at
# allocation, in order and only for a free context, as pmd_normalize.sby and
# pmd_pack.sby show. The issue hands out seqs in order, skips a malformed
# group at once, cuts an aborted one at any later cycle and reports each
# group's count a cycle later, as pmd_re_issue does, with credits returned on
# rob_free. An entry can be written in any cycle after its issue, an abort can
# hit any context at any time and stays until the context is allocated again,
# and the data are free.
#
# Reduction: the RE tag of each entry is replaced by its issue number. The
# issue gives seqs in issue order, so the entry that the drain reads is RE i
# of context c exactly when the read's number equals c's first number plus i,
# with i below the REs issued to c, and its seq is that number modulo 64. The
# converters and detectors only decide when an entry is written, which is free
# here. The bytes of a group depend only on its RE count and RE size, so the
# LLR values and the status word fields are free.
#
# The harness's context arrays are mapped to flops, because bitwuzla took
# half as long again on the induction with them as SMT arrays.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: vcd_sim on
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top pmd_pack_order_props pmd_pkg.sv pmd_axis_if.sv pmd_status_if.sv pmd_release_if.sv pmd_pack_drain.sv pmd_pack_order_props.sv
prep -top pmd_pack_order_props
memory_map

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_axis_if.sv
../../rtl/pmd_status_if.sv
../../rtl/pmd_release_if.sv
../../rtl/pmd_pack_drain.sv
pmd_pack_order_props.sv
