// DMA fault merge checker bind

bind pmd_dma_fault_merge pmd_dma_fault_merge_checker u_dma_fault_merge_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .ring_valid (ring.valid),
    .read_valid (read.valid),
    .read_count (count[0]),
    .write_count(count[1])
);
