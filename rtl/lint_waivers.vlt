`verilator_config

// Lint waivers, each with its reason in a comment on the same line
