// QRD checker bind

bind pmd_qrd pmd_qrd_checker #(
    .NR         (NR),
    .NT_MAX     (NT_MAX),
    .INTERVAL   (INTERVAL),
    .GROUP_SLOTS(GROUP_SLOTS)
) u_qrd_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in.valid),
    .in_ready(in.ready),
    .in_layers(in.layers),
    .in_sigma_e(in.sigma_e),
    .in_h_re(in.h_re),
    .in_h_im(in.h_im),
    .in_info({
      in.ctx, in.job_id, in.group_index, in.modulation, in.det_mode, in.bank, in.sigma_zero
    }),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_layers(out.layers),
    .out_r_re(out.r_re),
    .out_r_im(out.r_im),
    .out_q_re(out.q_re),
    .out_q_im(out.q_im),
    .out_perm(out.perm),
    .out_rank_deficient(out.rank_deficient),
    .out_sigma_e(out.sigma_e),
    .out_info({
      out.ctx, out.job_id, out.group_index, out.modulation, out.det_mode, out.bank, out.sigma_zero
    }),
    .fault_valid(fault.valid),
    .fault_code(fault.code)
);
