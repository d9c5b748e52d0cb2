// DMA write engine checker bind

bind pmd_dma_write pmd_dma_write_checker #(
    .GROUPS(GROUPS)
) u_dma_write_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .llr_tvalid     (llr.tvalid),
    .llr_tready     (llr.tready),
    .llr_tuser      (llr.tuser),
    .status_valid   (group_status.valid),
    .status_slot    (group_status.slot),
    .status_code    (group_status.code),
    .retired_valid  (retired.valid),
    .retired_slot   (retired.slot),
    .retired_code   (retired.code),
    .retired_pending(retired.pending),
    .open_valid     (u_group.open_valid),
    .open_entry     (u_group.open_entry),
    .formed_valid   (u_burst.formed_valid),
    .formed_entry   (u_burst.formed_entry),
    .issue_valid    (u_burst.issue_valid),
    .issue_block    (u_burst.issue_block),
    .issue_entry    (u_burst.issue_entry),
    .response_valid (u_burst.response_valid),
    .response_error (u_burst.response_error)
);
