// K-best level checker bind

bind pmd_kbest_level pmd_kbest_checker #(
    .LANES       (LANES),
    .ENGINE_W    (ENGINE_W),
    .HDR_DEPTH   (HDR_DEPTH),
    .LATENCY_FAST(pmd_pkg::KBEST_LEVEL_FAST),
    .LATENCY_SLOW(pmd_pkg::KBEST_LEVEL_SLOW)
) u_kbest_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_start      (in_start),
    .in_hdr_valid  (in_hdr_valid),
    .in_seq        (in_tag.seq),
    .in_slow       (in_slow),
    .in_engine     (in_engine),
    .out_start     (out_start),
    .out_hdr_valid (out_hdr_valid),
    .out_seq       (out_tag.seq),
    .out_slow      (out_slow),
    .out_ctx       (out_tag.ctx),
    .queue_count   (queue_count),
    .next_hdr_valid(next_hdr_valid),
    .next_ctx      (next_ctx)
);
