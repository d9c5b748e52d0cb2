// Small register FIFO

module pmd_dma_write_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic [COUNT_W-1:0] count
);

  logic [  WIDTH-1:0] storage     [DEPTH];
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;

  assign head = storage[read_index];

  // Store the pushed word
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_index] <= push_data;
    end
  end

  // Advance the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (push) begin
        write_index <= (32'(write_index) == DEPTH - 1) ? '0 : write_index + 1'b1;
      end
      if (pop) begin
        read_index <= (32'(read_index) == DEPTH - 1) ? '0 : read_index + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

endmodule
