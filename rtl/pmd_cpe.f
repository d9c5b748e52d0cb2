// top: pmd_top_cpe
-f rtl/pmd_core.f
rtl/pmd_axi_if.sv
rtl/pmd_dma_ar_if.sv
rtl/pmd_dma_r_if.sv
rtl/pmd_dma_stream_if.sv
rtl/pmd_dma_group_if.sv
rtl/pmd_dma_burst_if.sv
rtl/pmd_dma_buffer_if.sv
rtl/pmd_dma_ring.sv
rtl/pmd_dma_stream.sv
rtl/pmd_dma_read.sv
rtl/pmd_dma_arbiter.sv
rtl/pmd_dma_write_fifo.sv
rtl/pmd_dma_write_pack.sv
rtl/pmd_dma_write_burst.sv
rtl/pmd_dma_write_track.sv
rtl/pmd_dma_write.sv
rtl/pmd_dma_fault_merge.sv
rtl/pmd_dma_read_side.sv
rtl/pmd_dma.sv
rtl/pmd_axi_write_port.sv
rtl/pmd_axi_read_port.sv
rtl/pmd_top_cpe.sv
