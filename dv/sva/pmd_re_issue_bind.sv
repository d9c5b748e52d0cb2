// RE issue checker bind

bind pmd_re_issue pmd_re_issue_checker #(
    .RE_INTERVAL(RE_INTERVAL)
) u_re_issue_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .info_valid     (info.valid),
    .info_ctx       (info.ctx),
    .info_malformed (info.malformed),
    .info_slot      (info.slot),
    .info_layers    (info.layers),
    .info_modulation(info.modulation),
    .param_valid    (param.store[PARAM_RE_ISSUE]),
    .param_ctx      (param.ctx),
    .rob_free       (release_bus.rob_free),
    .re_valid       (re.valid),
    .re_ctx         (re.tag.ctx),
    .re_last        (re.tag.last),
    .re_layers      (re.tag.layers),
    .re_modulation  (re.tag.modulation),
    .held           (held),
    .issue          (issue),
    .cut            (cut),
    .current        (current),
    .job_aborted    (abort_bus.job_aborted),
    .read_pointer   (rebuf.read_pointer),
    .commit_pointer (rebuf.commit_pointer)
);
