// DMA write FIFO checker bind

bind pmd_dma_write_fifo pmd_dma_write_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_dma_write_fifo_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .push_data  (push_data),
    .pop        (pop),
    .head       (head),
    .count      (count),
    .write_index(write_index),
    .read_index (read_index)
);
