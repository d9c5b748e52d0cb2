// RE buffer room checker bind

// Only the top-level builds take this bind, from the checker list. The ingest unit bench
// plays a DMA that does not pace its channels by the RE buffer room, so it leaves it out.
bind pmd_ingest pmd_re_room_checker #(
    .DMA(DMA)
) u_re_room_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .re_payload_offered(re_state == STREAM_PAYLOAD && re_head_valid),
    .re_space          (re_space)
);
