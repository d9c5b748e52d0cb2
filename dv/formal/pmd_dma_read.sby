# Group read bursts of pmd_dma_read with both packet streams at full size:
# k-induction, depth 4. Read data is free (pmd_ram_1r1w_free.sv), because no
# property depends on its value. Descriptors pass the descriptor checks, with
# their buffers on a beat, ingest takes one job at a time, and the slave answers
# requested bursts in order with any response, and none from before a reset.
# Reset may come in any cycle. The stream framing and the drain bound are
# proved in pmd_dma_stream.sby.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: vcd_sim on
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top pmd_dma_read_props pmd_pkg.sv pmd_axis_if.sv pmd_fault_if.sv pmd_job_if.sv pmd_dma_ar_if.sv pmd_dma_r_if.sv pmd_flush_if.sv pmd_dma_stream_if.sv pmd_ram_1r1w_free.sv pmd_dma_stream.sv pmd_dma_read.sv pmd_dma_read_burst_checker.sv pmd_dma_read_burst_bind.sv pmd_dma_ar_checker.sv pmd_dma_ar_bind.sv pmd_dma_read_props.sv
prep -top pmd_dma_read_props

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_axis_if.sv
../../rtl/pmd_fault_if.sv
../../rtl/pmd_job_if.sv
../../rtl/pmd_dma_ar_if.sv
../../rtl/pmd_dma_r_if.sv
../../rtl/pmd_flush_if.sv
../../rtl/pmd_dma_stream_if.sv
pmd_ram_1r1w_free.sv
../../rtl/pmd_dma_stream.sv
../../rtl/pmd_dma_read.sv
../sva/pmd_dma_read_burst_checker.sv
../sva/pmd_dma_read_burst_bind.sv
../sva/pmd_dma_ar_checker.sv
../sva/pmd_dma_ar_bind.sv
pmd_dma_read_props.sv
