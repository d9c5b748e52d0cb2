// Job queue checker bind

// env_legal feeds only the formal harness, which assumes it
/* verilator lint_off PINCONNECTEMPTY */
bind pmd_job_queue pmd_job_queue_checker #(
    .NR (NR),
    .CPE(CPE),
    .DMA(DMA)
) u_job_queue_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .submit_valid     (ctrl.submit_valid),
    .submit_accept    (ctrl.submit_accept),
    .submit_image     (ctrl.submit_image),
    .abort_valid      (ctrl.abort_valid),
    .abort_id         (ctrl.abort_id),
    .abort_done       (ctrl.abort_done),
    .abort_found      (ctrl.abort_found),
    .completion_pop   (ctrl.completion_pop),
    .completion_push  (ctrl.completion_push),
    .completion       (ctrl.completion),
    .completion_level (ctrl.completion_level),
    .slots_used       (ctrl.slots_used),
    .slot_held        (slot_held),
    .start_valid      (job.start_valid),
    .start_ready      (job.start_ready),
    .start_id         (job.desc.job_id),
    .start_slot       (job.slot),
    .start_placeholder(job.placeholder),
    .pending_valid    (job.pending_valid),
    .job_abort_valid  (job.abort_valid),
    .job_abort_slot   (job.abort_slot),
    .status_valid     (status.valid),
    .status_slot      (status.slot),
    .status_code      (status.code),
    .status_job_last  (status.job_last),
    .done_valid       (job.done_valid),
    .done_slot        (job.done_slot),
    .done_cut         (job.done_cut),
    .context_held     (abort_bus.slot_busy),
    .status_pending   (status.pending),
    .last_offered     (abort_bus.last_offered),
    .last_offered_slot(abort_bus.last_offered_slot),
    .fault_valid      (fault.valid),
    .fault_code       (fault.code),
    .fault_job_id     (fault.job_id),
    .env_legal        ()
);
/* verilator lint_on PINCONNECTEMPTY */
