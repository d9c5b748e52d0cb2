// K-best engine checker bind

bind pmd_kbest_sorter pmd_kbest_sorter_checker #(
    .LEVEL_W(LEVEL_W),
    .PARENTS(PARENTS)
) u_kbest_sorter_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .load_start     (load_start),
    .loading        (loading),
    .incoming_valid (incoming.valid),
    .incoming_parent(incoming.parent),
    .popping        (popping),
    .count          (count),
    .skip           (skip),
    .survivors      (survivors),
    .top_valid      (top.valid),
    .top_ped        (top.ped),
    .top_parent     (top.parent),
    .top_rank       (top.rank)
);
