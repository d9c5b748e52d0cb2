`verilator_config

// Lint waivers, each with its reason in a comment on the same line
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmd_*_if.sv" -match "*Signal is not used: 'clk'*" // interfaces take clk and rst_n for the checkers bound to them
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmd_*_if.sv" -match "*Signal is not used: 'rst_n'*" // interfaces take clk and rst_n for the checkers bound to them
lint_off -rule UNUSEDPARAM -file "*rtl/pmd_pkg.sv" // each build uses only part of the package
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmd_ring_if.sv" // the handset has no descriptor ring DMA
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmd_llr_if.sv" -match "*'tag'*" // the packer needs only the context, sequence and overflow count of the tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmd_kbest_list_if.sv" -match "*Signal is not used: 'hdr_valid'*" // the list LLR unit starts each RE on its lane's start, and the header valid is read by its checker and the clock-gate checker
