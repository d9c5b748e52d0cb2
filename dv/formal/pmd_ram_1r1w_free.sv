// Register file with free read data

module pmd_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  // Load any word on a read and hold it otherwise, as the wrapper's read port does
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= free_data;
    end
  end

  logic unused_write;
  assign unused_write = ^{write_enable, write_address, write_data, read_address};

endmodule
