# Job queue in the handset and CPE configurations: k-induction, depth 2.
# Commands, group status and context release are free under the rules of APB
# and of the packer, which the checker states. Reset may come in any cycle.
# The four-entry slot arrays are mapped to flops, because bitwuzla took ten
# times as long on each induction with them as SMT arrays.

[tasks]
handset
cpe
cover

[options]
handset: mode prove
handset: depth 2
cpe: mode prove
cpe: depth 2
cover: mode cover
cover: vcd_sim on
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
~cpe: read_slang -G CPE=0 -G DMA=0 --top pmd_job_queue_props pmd_pkg.sv pmd_ctrl_if.sv pmd_abort_if.sv pmd_job_if.sv pmd_status_if.sv pmd_fault_if.sv pmd_desc_check.sv pmd_job_queue.sv pmd_job_queue_checker.sv pmd_job_queue_props.sv
cpe: read_slang -G CPE=1 -G DMA=1 --top pmd_job_queue_props pmd_pkg.sv pmd_ctrl_if.sv pmd_abort_if.sv pmd_job_if.sv pmd_status_if.sv pmd_fault_if.sv pmd_desc_check.sv pmd_job_queue.sv pmd_job_queue_checker.sv pmd_job_queue_props.sv
prep -top pmd_job_queue_props
memory_map

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_ctrl_if.sv
../../rtl/pmd_abort_if.sv
../../rtl/pmd_job_if.sv
../../rtl/pmd_status_if.sv
../../rtl/pmd_fault_if.sv
../../rtl/pmd_desc_check.sv
../../rtl/pmd_job_queue.sv
../sva/pmd_job_queue_checker.sv
pmd_job_queue_props.sv
