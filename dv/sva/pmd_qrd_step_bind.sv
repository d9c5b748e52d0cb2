// QRD column step checker bind

bind pmd_qrd_step pmd_qrd_step_checker #(
    .NR          (NR),
    .NT_MAX      (NT_MAX),
    .STEP        (STEP),
    .GROUP_SLOTS (GROUP_SLOTS),
    .INTERVAL    (INTERVAL),
    .TREE_LEVELS (TREE_LEVELS),
    .RING_DEPTH  (RING_DEPTH),
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .TAIL_DEPTH  (TAIL_DEPTH)
) u_step_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_valid    (start_valid),
    .start_slot     (start_slot),
    .pivot_valid    (pivot_valid),
    .pivot_slot     (pivot_info.slot),
    .sequence_active(sequence_active),
    .sequence_count (sequence_count),
    .sequence_row   (sequence_row),
    .column_load    (column_load),
    .tail_push      (phase_valid && 32'(phase_row) == NR),
    .tail_pop       (survivor_valid[TREE_LEVELS-1]),
    .done_valid     (done_valid),
    .done_pair      (done_pair),
    .done_tag       (done_tag),
    .final_valid    (final_valid),
    .final_slot     (final_tag.slot),
    .final_column   (final_tag.column),
    .final_re       (final_re),
    .final_im       (final_im),
    .serve_valid    (serve_valid),
    .serve_slot     (serve_slot),
    .serve_column   (serve_column)
);
