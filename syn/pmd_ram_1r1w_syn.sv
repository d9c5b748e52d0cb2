// Layout wrapper of a RAM written and read from flops
//
// The QRD column step's row store is 32 x 579 in the CPE, and the K-best row
// store of layer 0, the largest, is 32 x 159 in the handset (SYNTH_PARAMS).

module pmd_ram_1r1w_syn #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 159,
    localparam int unsigned ADDRESS_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                 write_enable,
    input logic [ADDRESS_W-1:0] write_address,
    input logic [    WIDTH-1:0] write_data,

    input  logic                 read_enable,
    input  logic [ADDRESS_W-1:0] read_address,
    output logic [    WIDTH-1:0] read_data
);

  logic                 held_write_enable;
  logic [ADDRESS_W-1:0] held_write_address;
  logic [    WIDTH-1:0] held_write_data;
  logic                 held_read_enable;
  logic [ADDRESS_W-1:0] held_read_address;
  logic [    WIDTH-1:0] stored_data;

  // Register the ports, as the unit's write side and its reader drive and take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_write_enable <= 1'b0;
      held_read_enable  <= 1'b0;
    end else begin
      held_write_enable <= write_enable;
      held_read_enable  <= read_enable;
    end
    held_write_address <= write_address;
    held_write_data    <= write_data;
    held_read_address  <= read_address;
    read_data          <= stored_data;
  end

  pmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (held_write_enable),
      .write_address(held_write_address),
      .write_data   (held_write_data),
      .read_enable  (held_read_enable),
      .read_address (held_read_address),
      .read_data    (stored_data)
  );

endmodule
