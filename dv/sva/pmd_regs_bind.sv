// Register file checker bind

bind pmd_regs pmd_regs_checker u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .submit_valid(ctrl.submit_valid),
    .ring_submit(ring.submit_accept),
    .ring_submit_valid(ring.submit_valid),
    .apb_submit(submit_write),
    .submit_accept(ctrl.submit_accept),
    .submit_overflow(submit_overflow),
    .abort_valid(ctrl.abort_valid),
    .completion_pop(ctrl.completion_pop),
    .completion_valid(ctrl.completion.valid),
    .completion_level(ctrl.completion_level),
    .capture_valid(capture_valid),
    .capture_clear(capture_clear),
    .capture_word({capture_group, capture_job_id, capture_code, capture_valid}),
    .event_valid(event_valid),
    .event_code_zero({
      event_code[3] == FAULT_NONE,
      event_code[2] == FAULT_NONE,
      event_code[1] == FAULT_NONE,
      event_code[0] == FAULT_NONE
    }),
    .fault_count_write(write_access && fault_count_hit),
    .fault_count(fault_count)
);
