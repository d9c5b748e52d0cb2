// Ingest checker bind

bind pmd_ingest pmd_ingest_checker #(
    .NR         (NR),
    .NT_MAX     (NT_MAX),
    .FAULT_DEPTH(16)
) u_ingest_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ch_tvalid      (ch.tvalid),
    .ch_tready      (ch.tready),
    .ch_tdata       (ch.tdata),
    .ch_tlast       (ch.tlast),
    .re_tvalid      (re.tvalid),
    .re_tready      (re.tready),
    .re_tdata       (re.tdata),
    .re_tlast       (re.tlast),
    .qrd_valid      (qrd.valid),
    .qrd_ready      (qrd.ready),
    .qrd_ctx        (qrd.ctx),
    .qrd_job_id     (qrd.job_id),
    .qrd_group_index(qrd.group_index),
    .qrd_sigma_e    (qrd.sigma_e),
    .qrd_h_re       (qrd.h_re),
    .qrd_h_im       (qrd.h_im),
    .info_valid     (info.valid),
    .held           (u_normalize.held),
    .ctx_free       (release_bus.ctx_free),
    .re_write       (rebuf.write_enable),
    .write_pointer  (write_pointer),
    .commit_pointer (commit_pointer),
    .read_pointer   (rebuf.read_pointer),
    .fault_count    (u_fault.count),
    .fault_pushes   (u_fault.pushes),
    .start_valid    (job.start_valid),
    .start_ready    (job.start_ready),
    .start_withdraw (job.start_withdraw),
    .done_valid     (job.done_valid)
);
