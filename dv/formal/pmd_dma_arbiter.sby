# Read arbiter pmd_dma_arbiter alone: k-induction, depth 3. Both requesters
# hold a request with its address and length until ready and request only
# legal bursts, as the ring and read proofs assert. The ring requests again
# only after the last beat of its read has reached it, and the read engine
# keeps at most 8 bursts in flight. The slave returns data only for bursts in
# flight of its ID, and none from before a reset. Reset may come in any cycle.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: vcd_sim on
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top pmd_dma_arbiter_props pmd_pkg.sv pmd_axi_if.sv pmd_dma_ar_if.sv pmd_dma_r_if.sv pmd_dma_arbiter.sv pmd_dma_arbiter_checker.sv pmd_dma_arbiter_bind.sv pmd_dma_arbiter_props.sv
prep -top pmd_dma_arbiter_props

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_axi_if.sv
../../rtl/pmd_dma_ar_if.sv
../../rtl/pmd_dma_r_if.sv
../../rtl/pmd_dma_arbiter.sv
../sva/pmd_dma_arbiter_checker.sv
../sva/pmd_dma_arbiter_bind.sv
pmd_dma_arbiter_props.sv
