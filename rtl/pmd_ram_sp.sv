// Single-port RAM wrapper

module pmd_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read old word on a write, hold when idle
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_enable) begin
        memory[address] <= write_data;
      end
      read_data <= memory[address];
    end
  end

endmodule
