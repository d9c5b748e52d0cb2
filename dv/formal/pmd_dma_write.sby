# Write engine pmd_dma_write whole, with its own four entries and 64-word
# buffer: k-induction, depth 3. The LLR stream keeps each group's slot and
# index and holds a beat until it is taken, the core reports each status beat
# in the next cycle, and the slave answers a burst only after its address and
# last beat with any response, including SLVERR and DECERR. Buffer read data is
# free (pmd_ram_1r1w_free.sv), because no property depends on its value.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang --top pmd_dma_write_props pmd_pkg.sv pmd_axi_if.sv pmd_axis_if.sv pmd_fault_if.sv pmd_job_if.sv pmd_status_if.sv pmd_dma_group_if.sv pmd_dma_burst_if.sv pmd_dma_buffer_if.sv pmd_ram_1r1w_free.sv pmd_dma_write_fifo.sv pmd_dma_write_pack.sv pmd_dma_write_burst.sv pmd_dma_write_track.sv pmd_dma_write.sv pmd_dma_write_checker.sv pmd_dma_write_bind.sv pmd_dma_write_props.sv
prep -top pmd_dma_write_props

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_axi_if.sv
../../rtl/pmd_axis_if.sv
../../rtl/pmd_fault_if.sv
../../rtl/pmd_job_if.sv
../../rtl/pmd_status_if.sv
../../rtl/pmd_dma_group_if.sv
../../rtl/pmd_dma_burst_if.sv
../../rtl/pmd_dma_buffer_if.sv
pmd_ram_1r1w_free.sv
../../rtl/pmd_dma_write_fifo.sv
../../rtl/pmd_dma_write_pack.sv
../../rtl/pmd_dma_write_burst.sv
../../rtl/pmd_dma_write_track.sv
../../rtl/pmd_dma_write.sv
../sva/pmd_dma_write_checker.sv
../sva/pmd_dma_write_bind.sv
pmd_dma_write_props.sv
