// Packer context checker bind

bind pmd_pack pmd_context_checker u_context_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .info_valid(info.valid),
    .info_ctx  (info.ctx),
    .ctx_free  (release_bus.ctx_free)
);
