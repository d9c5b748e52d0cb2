// Output packer checker bind

bind pmd_pack pmd_pack_checker #(
    .NT_MAX(NT_MAX),
    .DMA   (DMA)
) u_pack_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .lmmse_valid   (lmmse.valid),
    .lmmse_tag     (lmmse.tag),
    .kbest_valid   (kbest.valid),
    .kbest_tag     (kbest.tag),
    .info_valid    (info.valid),
    .info_ctx      (info.ctx),
    .info_malformed(info.malformed),
    .info_bus_error(info.bus_error),
    .param_valid   (param.store[PARAM_PACK]),
    .param_ctx     (param.ctx),
    .llr_tvalid    (llr.tvalid),
    .llr_tready    (llr.tready),
    .llr_tdata     (llr.tdata),
    .llr_tlast     (llr.tlast),
    .llr_tuser     (llr.tuser),
    .status_valid  (status.valid),
    .status_code   (status.code),
    .status_slot   (status.slot),
    .status_pending(status.pending),
    .job_aborted   (abort_bus.job_aborted),
    .ctx_free      (release_bus.ctx_free),
    .rob_free      (release_bus.rob_free),
    .ctx_held      (ctx_held),
    .rob_ready     (rob_ready),
    .rob_write     (rob_write),
    .rob_write_seq (rob_write_seq),
    .write_grant   (write_grant),
    .rob_read      (rob_read),
    .rob_read_seq  (rob_read_seq),
    .drain_ctx     (drain_ctx)
);
