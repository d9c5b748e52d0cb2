// Matrix-vector engine checker bind

bind pmd_mve pmd_mve_checker #(
    .NT_MAX     (NT_MAX),
    .RE_INTERVAL(NT_MAX),
    .LATENCY    (NT_MAX + BIAS + 2)
) u_mve_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .re_valid   (re.valid),
    .re_tag     (re.tag),
    .param_valid(param.store[PARAM_MVE]),
    .param_ctx  (param.ctx),
    .param_kbest(param.kbest),
    .out_valid  (out.valid),
    .out_tag    (out.tag),
    .out_x_re   (out.x_re),
    .out_x_im   (out.x_im)
);
