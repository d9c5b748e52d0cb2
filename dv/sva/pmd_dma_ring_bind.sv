// DMA ring fetch checker binds

bind pmd_dma_ring pmd_dma_ring_checker u_dma_ring_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ar_valid         (ar.valid),
    .ar_ready         (ar.ready),
    .ar_addr          (ar.addr),
    .ar_len           (ar.len),
    .r_valid          (r.valid),
    .r_data           (r.data),
    .r_error          (r.error),
    .r_last           (r.last),
    .beat_take        (beat_take),
    .enable           (ring.enable),
    .base             (ring.base),
    .size             (ring.size),
    .tail             (ring.tail),
    .halted           (ring.halted),
    .head_clear       (ring.head_clear),
    .slot_free        (ring.slot_free),
    .head             (ring.head),
    .halt             (ring.halt),
    .busy             (ring.busy),
    .submit_valid     (ring.submit_valid),
    .submit_image     (ring.submit_image),
    .submit_accept    (ring.submit_accept),
    .fault_valid      (fault.valid),
    .fault_code       (fault.code),
    .fault_job_id     (fault.job_id),
    .fault_group_index(fault.group_index)
);

bind pmd_dma_ring pmd_dma_ar_checker u_dma_ar_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .ar_valid(ar.valid),
    .ar_ready(ar.ready),
    .ar_addr (ar.addr),
    .ar_len  (ar.len)
);
