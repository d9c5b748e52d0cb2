// Gate-level Verilator control

`verilator_config

// Ignore the cell timing, because the run is zero-delay
lint_off -rule SPECIFYIGN -file "*/asap7sc7p5t_*.v"

// Make the testbench signals public for cocotb
public_flat_rw -module "pmd_*_gate_tb" -var "*"
public_flat_rw -module "pmd_top_hs_tb" -var "*"
public_flat_rw -module "pmd_top_cpe_tb" -var "*"
