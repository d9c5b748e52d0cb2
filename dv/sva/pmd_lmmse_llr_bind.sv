// LMMSE LLR unit checker bind

bind pmd_lmmse_llr pmd_lmmse_llr_checker #(
    .NT_MAX(NT_MAX)
) u_lmmse_llr_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in.valid),
    .in_tag     (in.tag),
    .in_x_re    (in.x_re),
    .in_x_im    (in.x_im),
    .param_valid(param.store[PARAM_LMMSE]),
    .param_ctx  (param.ctx),
    .out_valid  (out.valid),
    .out_tag    (out.tag),
    .out_missing(out.missing)
);
