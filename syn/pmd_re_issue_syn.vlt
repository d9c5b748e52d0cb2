`verilator_config

// Lint waivers of the RE issue synthesis wrapper
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmd_*_if.sv" -match "*is not driven, nor used*" // the wrapper leaves undriven the interface members that the RE issue never reads
