// DMA stream checker bind

bind pmd_dma_stream pmd_dma_read_checker #(
    .DEPTH      (DEPTH),
    .PACKET_TYPE(PACKET_TYPE)
) u_dma_read_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .tvalid       (out.tvalid),
    .tready       (out.tready),
    .tdata        (out.tdata),
    .tlast        (out.tlast),
    .tuser        (out.tuser),
    .reserved     (reserved),
    .write_pointer(write_pointer),
    .read_pointer (read_pointer),
    .write_valid  (control.write_valid),
    .reserve_valid(control.reserve_valid),
    .reserve_beats(control.reserve_beats),
    .room         (control.room),
    .cut          (control.cut),
    .drained      (control.drained)
);
