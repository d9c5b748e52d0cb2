// Reciprocal checker bind

bind pmd_recip pmd_recip_checker #(
    .TAG_W  (TAG_W),
    .LATENCY(STAGES)
) u_recip_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_value     (in_value),
    .in_tag       (in_tag),
    .out_valid    (out_valid),
    .out_z        (out_z),
    .out_position (out_position),
    .out_saturated(out_saturated),
    .out_tag      (out_tag)
);
