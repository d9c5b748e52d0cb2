// K-best context checker bind

bind pmd_kbest pmd_kbest_context_checker #(
    .NT_MAX(NT_MAX)
) u_kbest_context_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .info_valid (info.valid),
    .info_ctx   (info.ctx),
    .param_valid(param.store[PARAM_KBEST]),
    .param_ctx  (param.ctx),
    .param_r_re (param.kb_r_re),
    .param_r_im (param.kb_r_im),
    .accept     (accept),
    .accept_ctx (in.tag.ctx),
    .hdr_valid  (link_hdr_valid),
    .tag        (link_tag),
    .row_re     (level_row_re),
    .row_im     (level_row_im),
    .pivot_sq   (level_pivot_sq)
);
