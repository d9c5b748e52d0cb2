// Core shared by both builds
+incdir+rtl
rtl/pmd_pkg.sv
rtl/pmd_axis_if.sv
rtl/pmd_ctrl_if.sv
rtl/pmd_fault_if.sv
rtl/pmd_grp_info_if.sv
rtl/pmd_grp_param_if.sv
rtl/pmd_abort_if.sv
rtl/pmd_job_if.sv
rtl/pmd_flush_if.sv
rtl/pmd_llr_if.sv
rtl/pmd_qrd_in_if.sv
rtl/pmd_qrd_out_if.sv
rtl/pmd_re_if.sv
rtl/pmd_rebuf_if.sv
rtl/pmd_release_if.sv
rtl/pmd_ring_if.sv
rtl/pmd_status_if.sv
rtl/pmd_table_if.sv
rtl/pmd_vec_if.sv
rtl/pmd_kbest_list_if.sv
rtl/pmd_ram_1r1w_tile.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_clock_gate.sv
rtl/pmd_recip.sv
rtl/pmd_cordic.sv
rtl/pmd_desc_check.sv
rtl/pmd_regs.sv
rtl/pmd_job_queue.sv
rtl/pmd_normalize.sv
rtl/pmd_ingest_fault.sv
rtl/pmd_ingest_skid.sv
rtl/pmd_ingest.sv
rtl/pmd_re_issue.sv
rtl/pmd_qrd_norm.sv
rtl/pmd_qrd_pivot.sv
rtl/pmd_qrd_phase.sv
rtl/pmd_qrd_level.sv
rtl/pmd_qrd_step.sv
rtl/pmd_qrd.sv
rtl/pmd_select.sv
rtl/pmd_rinv_backsub.sv
rtl/pmd_rinv_filter.sv
rtl/pmd_rinv_scale.sv
rtl/pmd_rinv.sv
rtl/pmd_mve.sv
rtl/pmd_lmmse_llr.sv
rtl/pmd_kbest_expand.sv
rtl/pmd_kbest_sorter.sv
rtl/pmd_kbest_level.sv
rtl/pmd_kbest.sv
rtl/pmd_kbest_gate.sv
rtl/pmd_list_llr.sv
rtl/pmd_pack_convert.sv
rtl/pmd_pack_drain.sv
rtl/pmd_pack.sv
rtl/pmd_core.sv
