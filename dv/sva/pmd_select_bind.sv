// Detector selector checker bind

bind pmd_select pmd_select_checker #(
    .NT_MAX(NT_MAX)
) u_select_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid          (in.valid),
    .in_ready          (in.ready),
    .metric_valid      (metric_valid),
    .metric_load       (in.valid && in.ready),
    .metric_ctx        (metric_ctx),
    .metric_group_index(metric_group_index),
    .out_load          (metric_valid && out_ready),
    .in_ctx            (in.ctx),
    .in_group_index    (in.group_index),
    .in_layers         (in.layers),
    .in_sigma_e        (in.sigma_e),
    .out_valid         (out.valid),
    .out_ready         (out.ready),
    .out_ctx           (out.ctx),
    .out_group_index   (out.group_index),
    .out_layers        (out.layers),
    .out_sigma_e       (out.sigma_e),
    .out_det_mode      (out.det_mode),
    .out_kbest         (out.kbest)
);
