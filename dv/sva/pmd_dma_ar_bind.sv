// DMA read request checker bind

bind pmd_dma_read pmd_dma_ar_checker u_dma_ar_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .ar_valid(ar.valid),
    .ar_ready(ar.ready),
    .ar_addr (ar.addr),
    .ar_len  (ar.len)
);
