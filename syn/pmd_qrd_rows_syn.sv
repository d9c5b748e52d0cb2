// QRD row store layout wrapper

module pmd_qrd_rows_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_CPE,
    parameter int unsigned NT_MAX = NT_MAX_CPE,
    parameter int unsigned GROUP_SLOTS = 32,
    localparam int unsigned GROUP_SLOT_W = $clog2(GROUP_SLOTS),
    localparam int unsigned ROW_DATA_W = $clog2(NT_MAX) + 2 * QR_W * (NT_MAX + NR)
) (
    input logic clk,
    input logic rst_n,

    // Row writes from the column step
    input logic                    write_enable,
    input logic [GROUP_SLOT_W-1:0] write_slot,
    input logic [  ROW_DATA_W-1:0] write_data,

    // Group reads into the output register
    input  logic                    read_enable,
    input  logic [GROUP_SLOT_W-1:0] read_slot,
    output logic [  ROW_DATA_W-1:0] read_data
);

  logic                    held_write_enable;
  logic [GROUP_SLOT_W-1:0] held_write_slot;
  logic [  ROW_DATA_W-1:0] held_write_data;
  logic                    held_read_enable;
  logic [GROUP_SLOT_W-1:0] held_read_slot;
  logic [  ROW_DATA_W-1:0] stored_data;

  // Register the ports, as the step and the output register drive them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_write_enable <= 1'b0;
      held_read_enable  <= 1'b0;
    end else begin
      held_write_enable <= write_enable;
      held_read_enable  <= read_enable;
    end
    held_write_slot <= write_slot;
    held_write_data <= write_data;
    held_read_slot  <= read_slot;
    read_data       <= stored_data;
  end

  pmd_ram_1r1w #(
      .DEPTH(GROUP_SLOTS),
      .WIDTH(ROW_DATA_W)
  ) u_rows (
      .clk          (clk),
      .write_enable (held_write_enable),
      .write_address(held_write_slot),
      .write_data   (held_write_data),
      .read_enable  (held_read_enable),
      .read_address (held_read_slot),
      .read_data    (stored_data)
  );

endmodule
