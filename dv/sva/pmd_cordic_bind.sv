// CORDIC lane checker bind

bind pmd_cordic pmd_cordic_checker u_cordic_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .stage_valid(stage_valid),
    .stage_x    (stage_x),
    .stage_y    (stage_y)
);
