// R inversion checker bind

bind pmd_rinv pmd_rinv_checker #(
    .NT_MAX      (NT_MAX),
    .GROUP_PERIOD(NT_MAX > 4 ? 192 : 48),
    .INDEX_W     (INDEX_W),
    .STEP_W      (STEP_W)
) u_rinv_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in.valid),
    .in_ready       (in.ready),
    .in_ctx         (in.ctx),
    .in_kbest       (in.kbest),
    .in_layers      (in.layers),
    .param_valid    (param.valid),
    .param_ctx      (param.ctx),
    .param_kbest    (param.kbest),
    .param_mve_shift(param.mve_shift),
    .param_ped_shift(param.ped_shift),
    .prep_result    (prep_result),
    .prep_step      (prep_step),
    .prep_returned  (prep_returned),
    .prep_expected  (prep_expected),
    .inverse_write  (u_backsub.result_valid),
    .inverse_written(u_backsub.written[u_backsub.result_row][u_backsub.result_column])
);
