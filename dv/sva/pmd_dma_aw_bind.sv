// DMA write channel checker bind

bind pmd_dma_write pmd_dma_aw_checker u_dma_aw_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (axi.awid),
    .awaddr (axi.awaddr),
    .awlen  (axi.awlen),
    .awsize (axi.awsize),
    .awburst(axi.awburst),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .wdata  (axi.wdata),
    .wstrb  (axi.wstrb),
    .wlast  (axi.wlast),
    .wvalid (axi.wvalid),
    .wready (axi.wready),
    .bvalid (axi.bvalid),
    .bready (axi.bready)
);
