// RAM reset monitor bind

// The testbench names its top-level module in PMD_BENCH. Its rst_n pin and its
// powered flop together make the reset of everything below it.
bind pmd_ram_1r1w pmd_ram_reset_monitor #(
    .DEPTH(DEPTH)
) u_reset_monitor (
    .clk          (clk),
    .in_reset     (!($root.`PMD_BENCH.rst_n && $root.`PMD_BENCH.powered)),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);
