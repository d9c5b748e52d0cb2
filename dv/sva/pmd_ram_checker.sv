// RAM wrapper checker

module pmd_ram_checker #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address,
    input logic [        WIDTH-1:0] write_data,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address,
    input logic [        WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] written;
  logic expect_valid;
  logic [WIDTH-1:0] expect_data;
  logic read_in_range;
  logic write_in_range;

  // Start with no word written
  initial begin
    written = '0;
    expect_valid = 1'b0;
  end

  assign read_in_range  = 32'(read_address) < DEPTH;
  assign write_in_range = 32'(write_address) < DEPTH;

  // Skip edges at time 0. Random initial values can give this copy of clk a
  // rising edge there that the RAM itself does not see.
  default clocking @(posedge clk);
  endclocking

  default disable iff ($time == 0);

  // Track the expected read word
  always @(posedge clk) begin
    if ($time != 0) begin
      if (read_enable && read_in_range) begin
        expect_valid <= written[read_address];
        expect_data  <= shadow[read_address];
      end
      if (write_enable && write_in_range) begin
        shadow[write_address]  <= write_data;
        written[write_address] <= 1'b1;
      end
    end
  end

  // Addresses known and in range
  a_write_address_known :
  assert property (write_enable |-> !$isunknown(write_address))
  else $error("write address unknown");

  a_read_address_known :
  assert property (read_enable |-> !$isunknown(read_address))
  else $error("read address unknown");

  a_write_address_range :
  assert property (write_enable |-> write_in_range)
  else $error("write address %0d beyond depth %0d", write_address, DEPTH);

  a_read_address_range :
  assert property (read_enable |-> read_in_range)
  else $error("read address %0d beyond depth %0d", read_address, DEPTH);

  // Read data matches the shadow copy. A read that meets a write to the same
  // address returns the old word, and read_data holds while no read is made.
  a_read_data :
  assert property (expect_valid |-> read_data == expect_data)
  else $error("read data %h, expected %h", read_data, expect_data);

  c_read_during_write :
  cover property (read_enable && write_enable && read_address == write_address);

endmodule
