// K-best row store layout wrapper

module pmd_kbest_rows_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned LAYER = 0,
    localparam int unsigned ENTRIES = NT_MAX - LAYER,
    localparam int unsigned PIVOT_SQ_W = 2 * KB_R_W - 1,
    localparam int unsigned ROW_WORD_W = 2 * ENTRIES * KB_R_W + PIVOT_SQ_W
) (
    input logic clk,
    input logic rst_n,

    // Row writes from the parameter broadcast
    input logic                  write_enable,
    input logic [     CTX_W-1:0] write_ctx,
    input logic [ROW_WORD_W-1:0] write_data,

    // Reads on the header pop of the level above
    input  logic                  read_enable,
    input  logic [     CTX_W-1:0] read_ctx,
    output logic [ROW_WORD_W-1:0] read_data
);

  logic                  held_write_enable;
  logic [     CTX_W-1:0] held_write_ctx;
  logic [ROW_WORD_W-1:0] held_write_data;
  logic                  held_read_enable;
  logic [     CTX_W-1:0] held_read_ctx;
  logic [ROW_WORD_W-1:0] stored_data;

  // Register the ports, as the broadcast, the header queue and the expander drive and take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_write_enable <= 1'b0;
      held_read_enable  <= 1'b0;
    end else begin
      held_write_enable <= write_enable;
      held_read_enable  <= read_enable;
    end
    held_write_ctx  <= write_ctx;
    held_write_data <= write_data;
    held_read_ctx   <= read_ctx;
    read_data       <= stored_data;
  end

  pmd_ram_1r1w #(
      .DEPTH(CTX),
      .WIDTH(ROW_WORD_W)
  ) u_row_store (
      .clk          (clk),
      .write_enable (held_write_enable),
      .write_address(held_write_ctx),
      .write_data   (held_write_data),
      .read_enable  (held_read_enable),
      .read_address (held_read_ctx),
      .read_data    (stored_data)
  );

endmodule
