// Requests-that-meet checker bind

bind pmd_core pmd_meet_checker u_meet_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .completion_push(ctrl.completion_push),
    .completion_pop(ctrl.completion_pop),
    .completion_level(ctrl.completion_level),
    .ingest_abort(job.abort_valid),
    .fault_valid({
      fault_dma.valid, fault_qrd.valid, fault_issue.valid, fault_ingest.valid, fault_queue.valid
    }),
    .fault_code(
    '{fault_queue.code, fault_ingest.code, fault_issue.code, fault_qrd.code, fault_dma.code}
    ),
    .select_valid(qrd_out.valid),
    .select_ready(qrd_out.ready),
    .select_bank(qrd_out.bank),
    .select_modulation(qrd_out.modulation),
    .param_valid(param.valid),
    .label_bank(tables.label_bank),
    .label_modulation(tables.label_mod),
    .info_valid(info.valid),
    .info_job_id(info.job_id),
    .info_group_index(info.group_index),
    .ctx_free(release_bus.ctx_free)
);
