// Checkers and their binds. Binds to CPE units do nothing in the handset build.
dv/sva/pmd_axi_checker.sv
dv/sva/pmd_context_checker.sv
dv/sva/pmd_cordic_checker.sv
dv/sva/pmd_dma_ar_checker.sv
dv/sva/pmd_dma_arbiter_checker.sv
dv/sva/pmd_dma_aw_checker.sv
dv/sva/pmd_dma_fault_merge_checker.sv
dv/sva/pmd_dma_read_burst_checker.sv
dv/sva/pmd_dma_read_checker.sv
dv/sva/pmd_dma_ring_checker.sv
dv/sva/pmd_dma_write_checker.sv
dv/sva/pmd_dma_write_fifo_checker.sv
dv/sva/pmd_ingest_checker.sv
dv/sva/pmd_job_queue_checker.sv
dv/sva/pmd_kbest_checker.sv
dv/sva/pmd_kbest_context_checker.sv
dv/sva/pmd_kbest_expand_checker.sv
dv/sva/pmd_kbest_gate_checker.sv
dv/sva/pmd_kbest_sorter_checker.sv
dv/sva/pmd_list_llr_checker.sv
dv/sva/pmd_lmmse_llr_checker.sv
dv/sva/pmd_meet_checker.sv
dv/sva/pmd_mve_checker.sv
dv/sva/pmd_pack_checker.sv
dv/sva/pmd_qrd_checker.sv
dv/sva/pmd_qrd_step_checker.sv
dv/sva/pmd_re_room_checker.sv
dv/sva/pmd_ram_checker.sv
dv/sva/pmd_re_issue_checker.sv
dv/sva/pmd_recip_checker.sv
dv/sva/pmd_regs_checker.sv
dv/sva/pmd_rinv_checker.sv
dv/sva/pmd_select_checker.sv
dv/sva/pmd_unit_reset.sv
dv/sva/pmd_cordic_bind.sv
dv/sva/pmd_dma_ar_bind.sv
dv/sva/pmd_dma_arbiter_bind.sv
dv/sva/pmd_dma_aw_bind.sv
dv/sva/pmd_dma_bind.sv
dv/sva/pmd_dma_fault_merge_bind.sv
dv/sva/pmd_dma_read_bind.sv
dv/sva/pmd_dma_read_burst_bind.sv
dv/sva/pmd_dma_ring_bind.sv
dv/sva/pmd_dma_write_bind.sv
dv/sva/pmd_dma_write_fifo_bind.sv
dv/sva/pmd_ingest_bind.sv
dv/sva/pmd_job_queue_bind.sv
dv/sva/pmd_kbest_bind.sv
dv/sva/pmd_kbest_context_bind.sv
dv/sva/pmd_kbest_expand_bind.sv
dv/sva/pmd_kbest_gate_bind.sv
dv/sva/pmd_kbest_sorter_bind.sv
dv/sva/pmd_list_llr_bind.sv
dv/sva/pmd_lmmse_llr_bind.sv
dv/sva/pmd_meet_bind.sv
dv/sva/pmd_mve_bind.sv
dv/sva/pmd_normalize_bind.sv
dv/sva/pmd_pack_bind.sv
dv/sva/pmd_pack_context_bind.sv
dv/sva/pmd_qrd_bind.sv
dv/sva/pmd_qrd_step_bind.sv
dv/sva/pmd_re_room_bind.sv
dv/sva/pmd_ram_1r1w_bind.sv
dv/sva/pmd_re_issue_bind.sv
dv/sva/pmd_recip_bind.sv
dv/sva/pmd_regs_bind.sv
dv/sva/pmd_rinv_bind.sv
dv/sva/pmd_select_bind.sv
