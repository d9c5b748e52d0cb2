// Single-port RAM checker bind

bind pmd_ram_sp pmd_ram_checker #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .ONE_PORT(1'b1)
) u_ram_checker (
    .clk          (clk),
    .write_enable (enable & write_enable),
    .write_address(address),
    .write_data   (write_data),
    .read_enable  (enable),
    .read_address (address),
    .read_data    (read_data)
);
