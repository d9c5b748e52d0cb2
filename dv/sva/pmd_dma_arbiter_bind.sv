// DMA read channel checker bind

bind pmd_dma_arbiter pmd_dma_arbiter_checker u_dma_arbiter_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .arvalid     (axi.arvalid),
    .arready     (axi.arready),
    .arid        (axi.arid),
    .araddr      (axi.araddr),
    .arlen       (axi.arlen),
    .rvalid      (axi.rvalid),
    .rready      (axi.rready),
    .rid         (axi.rid),
    .rlast       (axi.rlast),
    .ring_r_valid(ring_r.valid),
    .ring_r_last (ring_r.last),
    .data_r_valid(data_r.valid)
);
