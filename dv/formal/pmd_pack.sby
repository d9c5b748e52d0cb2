# Context release of pmd_pack in the handset build: k-induction, depth 2.
# Every input is free, except that contexts are allocated in order and only
# when free, which the allocator proof (pmd_normalize.sby) shows and the
# checker asserts in every simulation. Reorder-buffer data is free
# (pmd_ram_1r1w_free.sv). The proof holds at the full 32 contexts because
# contexts are allocated and released in order. The cover task leaves out the
# checker's cover points of 32 contexts held, which the allocator proof reaches.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: vcd_sim on
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top pmd_pack_props pmd_pkg.sv pmd_llr_if.sv pmd_grp_info_if.sv pmd_grp_param_if.sv pmd_axis_if.sv pmd_status_if.sv pmd_release_if.sv pmd_abort_if.sv pmd_ram_1r1w_free.sv pmd_pack_convert.sv pmd_pack_drain.sv pmd_pack.sv pmd_context_checker.sv pmd_pack_props.sv
prep -top pmd_pack_props
cover: chformal -cover -remove c:u_context_checker.c_*

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_llr_if.sv
../../rtl/pmd_grp_info_if.sv
../../rtl/pmd_grp_param_if.sv
../../rtl/pmd_axis_if.sv
../../rtl/pmd_status_if.sv
../../rtl/pmd_release_if.sv
../../rtl/pmd_abort_if.sv
pmd_ram_1r1w_free.sv
../../rtl/pmd_pack_convert.sv
../../rtl/pmd_pack_drain.sv
../../rtl/pmd_pack.sv
../sva/pmd_context_checker.sv
pmd_pack_props.sv
