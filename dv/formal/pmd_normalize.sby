# Context allocator of ingest, pmd_normalize in the handset build: k-induction,
# depth 2. Every input is free, and the packer's frees are a constrained input
# that frees only a held context, which the checker asserts in every simulation.
# Allocation and release are in order, so the proof holds at the full 32
# contexts without reduction. The channel data path does not bear on the
# properties and is left free.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: vcd_sim on
cover: depth 72

[engines]
smtbmc bitwuzla

[script]
read_slang --top pmd_normalize_props pmd_pkg.sv pmd_qrd_in_if.sv pmd_grp_info_if.sv pmd_normalize.sv pmd_context_checker.sv pmd_normalize_bind.sv pmd_normalize_props.sv
prep -top pmd_normalize_props

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_qrd_in_if.sv
../../rtl/pmd_grp_info_if.sv
../../rtl/pmd_normalize.sv
../sva/pmd_context_checker.sv
../sva/pmd_normalize_bind.sv
pmd_normalize_props.sv
