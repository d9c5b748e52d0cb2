// DMA ring fetch checker bind

bind pmd_dma_ring pmd_dma_ring_checker u_dma_ring_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ar_valid     (ar.valid),
    .beat_take    (beat_take),
    .submit_valid (ring.submit_valid),
    .submit_accept(ring.submit_accept),
    .halted       (ring.halted),
    .head_clear   (ring.head_clear),
    .head         (ring.head),
    .busy         (ring.busy)
);
