// K-best clock gate checker bind

// The lead is the MVE latency less the cycle the enable flop takes.
bind pmd_core pmd_kbest_gate_checker #(
    .LANES    (KBEST_LANES),
    .WAKE_LEAD(NT_MAX + $clog2(NR) + 5)
) u_kbest_gate_checker (
    .clk           (clk),
    .gated_clk     (kbest_clk),
    .rst_n         (rst_n),
    .clk_force     (kbest_clk_force),
    .enable        (kbest_enable),
    .hold          (kbest_hold),
    .re_issue      (re_issued.valid && re_issued.tag.kbest),
    .accept        (estimate.valid && estimate.tag.kbest),
    .info_valid    (kbest_info.valid),
    .group_take    (selected.valid && selected.ready && selected.kbest),
    .group_param   (param.valid && param.kbest),
    .list_hdr_valid(final_list.hdr_valid),
    .list_valid    (final_list.valid),
    .list_last     (final_list.last),
    .llr_valid     (kbest_llr.valid)
);
