// Register file checker bind

bind pmd_ram_1r1w pmd_ram_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_checker (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_data),
    .read_enable  (read_enable),
    .read_address (read_address),
    .read_data    (read_data)
);
