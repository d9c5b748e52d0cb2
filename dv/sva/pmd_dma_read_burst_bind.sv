// DMA group read burst checker bind

bind pmd_dma_read pmd_dma_read_burst_checker u_dma_read_burst_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ch_reserve_valid(ch_control.reserve_valid),
    .re_reserve_valid(re_control.reserve_valid),
    .reserve_beats   (ch_control.reserve_beats),
    .ar_valid        (ar.valid),
    .ar_ready        (ar.ready),
    .ar_len          (ar.len),
    .r_valid         (r.valid),
    .ch_write_valid  (ch_control.write_valid),
    .re_write_valid  (re_control.write_valid),
    .ch_room         (ch_control.room),
    .re_room         (re_control.room),
    .ch_packet_valid (ch_control.packet_valid),
    .re_packet_valid (re_control.packet_valid),
    .ch_packet_full  (ch_control.packet_full),
    .re_packet_full  (re_control.packet_full),
    .cut             (cut),
    .ch_drained      (ch_control.drained),
    .re_drained      (re_control.drained)
);
