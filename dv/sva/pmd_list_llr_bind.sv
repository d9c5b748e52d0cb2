// List LLR unit checker bind

bind pmd_list_llr pmd_list_llr_checker #(
    .NT_MAX (NT_MAX),
    .LANES  (LANES),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_list_llr_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_start     (slot_start),
    .slot_last      (slot_last),
    .slot_valid     (slot_valid),
    .slot_ped       (slot_ped),
    .slot_path      (slot_path),
    .lane_layers    (lane_layers),
    .lane_bits      (lane_bits),
    .lane_axis_label(lane_axis_label),
    .lane_bit_map   (lane_bit_map),
    .hdr_valid      (in.hdr_valid),
    .hdr_ctx        (in.hdr_tag.ctx),
    .next_hdr_valid (in.next_hdr_valid),
    .next_ctx       (in.next_ctx),
    .out_valid      (out.valid),
    .out_llr        (out.llr),
    .out_missing    (out.missing)
);
