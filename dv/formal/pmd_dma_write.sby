# Write engine pmd_dma_write whole, with its own four entries and 64-word
# buffer: k-induction, depth 2. The LLR stream keeps each group's slot and
# index and holds a beat until it is taken, sends beats only for slots started
# since the last reset, the core reports each status beat in the next cycle,
# descriptors put the LLR buffer on a beat, and the slave answers a burst only
# after its address and last beat with any response, including SLVERR and
# DECERR. Reset may come in any cycle. Buffer read data is free
# (pmd_ram_1r1w_free.sv), because no property depends on its value. The prove
# task proves the group and burst properties and the axi task the AXI write
# rules, each with its own lemmas, so that neither induction carries the other.
# The cover task leaves out eight bursts in flight, which is deeper than its 30
# steps and is reached by the CPE top-level tests.

[tasks]
prove
axi
cover

[options]
prove: mode prove
prove: depth 2
axi: mode prove
axi: depth 2
cover: mode cover
cover: vcd_sim on
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang --top pmd_dma_write_props pmd_pkg.sv pmd_axi_if.sv pmd_axis_if.sv pmd_fault_if.sv pmd_job_if.sv pmd_status_if.sv pmd_dma_group_if.sv pmd_dma_burst_if.sv pmd_dma_buffer_if.sv pmd_ram_1r1w_free.sv pmd_dma_write_fifo.sv pmd_dma_write_pack.sv pmd_dma_write_burst.sv pmd_dma_write_track.sv pmd_dma_write.sv pmd_dma_write_checker.sv pmd_dma_write_bind.sv pmd_dma_aw_checker.sv pmd_dma_aw_bind.sv pmd_dma_write_props.sv
prep -top pmd_dma_write_props
cover: chformal -cover -remove c:u_write.u_dma_aw_checker.c_writes_full
prove: chformal -assert -remove c:a_lemma_axi c:a_lemma_wlast c:a_lemma_page c:a_lemma_align c:u_write.u_dma_aw_checker.a_*
axi: chformal -assert -remove c:a_lemma_entry c:a_lemma_order c:a_lemma_burst c:a_lemma_sequence c:a_lemma_pack c:a_lemma_address c:u_write.u_dma_write_checker.a_*

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_axi_if.sv
../../rtl/pmd_axis_if.sv
../../rtl/pmd_fault_if.sv
../../rtl/pmd_job_if.sv
../../rtl/pmd_status_if.sv
../../rtl/pmd_dma_group_if.sv
../../rtl/pmd_dma_burst_if.sv
../../rtl/pmd_dma_buffer_if.sv
pmd_ram_1r1w_free.sv
../../rtl/pmd_dma_write_fifo.sv
../../rtl/pmd_dma_write_pack.sv
../../rtl/pmd_dma_write_burst.sv
../../rtl/pmd_dma_write_track.sv
../../rtl/pmd_dma_write.sv
../sva/pmd_dma_write_checker.sv
../sva/pmd_dma_write_bind.sv
../sva/pmd_dma_aw_checker.sv
../sva/pmd_dma_aw_bind.sv
pmd_dma_write_props.sv
