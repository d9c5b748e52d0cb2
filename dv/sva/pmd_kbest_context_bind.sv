// K-best context checker bind

bind pmd_kbest pmd_kbest_context_checker u_kbest_context_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .info_valid (info.valid),
    .info_ctx   (info.ctx),
    .param_valid(param.valid),
    .param_ctx  (param.ctx),
    .re_valid   (in.valid),
    .re_kbest   (in.tag.kbest),
    .re_ctx     (in.tag.ctx)
);
