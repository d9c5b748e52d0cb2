// K-best expander checker bind

bind pmd_kbest_expand pmd_kbest_expand_checker u_kbest_expand_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_start   (in_start),
    .stage_start({s6.start, s5.start, s4.start, s3.start, s2.start, s1.start, parent_start})
);
