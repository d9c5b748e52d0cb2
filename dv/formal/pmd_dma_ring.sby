# Descriptor ring fetch pmd_dma_ring alone: k-induction, depth 2. The ring
# registers are free, with the base on a 64-byte entry as RING_BASE_LO keeps
# it, and a descriptor is entered only while it is offered. The arbiter
# delivers the beats of the requested read with RLAST on the last, and a beat
# with none owed, standing for a response from before reset, may come at any
# time. Reset may come in any cycle.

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
read_slang --top pmd_dma_ring_props pmd_pkg.sv pmd_ring_if.sv pmd_fault_if.sv pmd_dma_ar_if.sv pmd_dma_r_if.sv pmd_dma_ring.sv pmd_dma_ring_checker.sv pmd_dma_ar_checker.sv pmd_dma_ring_bind.sv pmd_dma_ring_props.sv
prep -top pmd_dma_ring_props

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_ring_if.sv
../../rtl/pmd_fault_if.sv
../../rtl/pmd_dma_ar_if.sv
../../rtl/pmd_dma_r_if.sv
../../rtl/pmd_dma_ring.sv
../sva/pmd_dma_ring_checker.sv
../sva/pmd_dma_ar_checker.sv
../sva/pmd_dma_ring_bind.sv
pmd_dma_ring_props.sv
