// QRD column step shell for layout

// This file defines pmd_qrd_step in place of the RTL module, so that a layout of pmd_qrd
// holds the QRD's own logic and the row stores without the column steps. List it instead of
// rtl/pmd_qrd_step.sv. The row store is the step's own, a pmd_ram_1r1w with the same word
// layout, read by the QRD's own logic. Its write enable and address and the row flags come
// from a chain that is fed by the fold of the read port, as the step's result registers
// drive them. The write data are tied low, because the write side was laid out with the
// row store on its own. Outputs that only reach the norm unit shell and the other step
// shells are tied low.

module pmd_qrd_step
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned STEP = 0,
    parameter int unsigned GROUP_SLOTS = 16,
    localparam int unsigned GROUP_SLOT_W = $clog2(GROUP_SLOTS),
    localparam int unsigned COLUMNS = NT_MAX + NR,
    localparam int unsigned COLUMN_W = $clog2(COLUMNS),
    localparam int unsigned LAYER_W = $clog2(NT_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                    start_valid,
    input logic [GROUP_SLOT_W-1:0] start_slot,
    input logic [             3:0] start_layers,
    input logic [ EXTENSION_W-1:0] start_extension,
    input logic [      NT_MAX-1:0] start_taken,
    input logic [      NORM_W-1:0] start_norm     [NT_MAX],

    output logic                           fetch_valid,
    output logic        [GROUP_SLOT_W-1:0] fetch_slot,
    output logic        [    COLUMN_W-1:0] fetch_column,
    input  logic signed [   QR_WORK_W-1:0] fetch_re    [NR],
    input  logic signed [   QR_WORK_W-1:0] fetch_im    [NR],

    output logic                    next_valid,
    output logic [GROUP_SLOT_W-1:0] next_slot,
    output logic [             3:0] next_layers,
    output logic [ EXTENSION_W-1:0] next_extension,
    output logic [      NT_MAX-1:0] next_taken,
    output logic [      NORM_W-1:0] next_norm     [NT_MAX],

    input  logic                           serve_valid,
    input  logic        [GROUP_SLOT_W-1:0] serve_slot,
    input  logic        [    COLUMN_W-1:0] serve_column,
    output logic signed [   QR_WORK_W-1:0] serve_re    [NR],
    output logic signed [   QR_WORK_W-1:0] serve_im    [NR],

    output logic                           row_valid,
    output logic        [GROUP_SLOT_W-1:0] row_slot,
    output logic                           row_rank_deficient,
    input  logic                           row_read,
    input  logic        [GROUP_SLOT_W-1:0] row_read_slot,
    output logic        [     LAYER_W-1:0] row_perm,
    output logic signed [        QR_W-1:0] row_r_re          [NT_MAX],
    output logic signed [        QR_W-1:0] row_r_im          [NT_MAX],
    output logic signed [        QR_W-1:0] row_q_re          [    NR],
    output logic signed [        QR_W-1:0] row_q_im          [    NR]
);

  localparam int unsigned SHELL_W = 4;
  localparam int unsigned ROW_DATA_W = LAYER_W + 2 * QR_W * (NT_MAX + NR);

  // Result registers of the step
  typedef struct packed {
    logic                    write;
    logic [GROUP_SLOT_W-1:0] slot;
    logic                    rank_deficient;
  } result_t;

  logic    [        SHELL_W-1:0] folded;
  logic    [$bits(result_t)-1:0] chain;
  result_t                       result;
  logic    [     ROW_DATA_W-1:0] stored_data;

  // Fold the read port, which the QRD's own logic drives
  pmd_observe_syn #(
      .WIDTH    (GROUP_SLOT_W + 1),
      .OBSERVE_W(SHELL_W)
  ) u_observe (
      .clk    (clk),
      .bits   ({row_read, row_read_slot}),
      .observe(folded)
  );

  // Drive the write control and the row flags
  pmd_load_chain_syn #(
      .WIDTH ($bits(result_t)),
      .LOAD_W(SHELL_W)
  ) u_load (
      .clk      (clk),
      .load_data(folded),
      .chain    (chain)
  );

  assign result = result_t'(chain);

  pmd_ram_1r1w #(
      .DEPTH(GROUP_SLOTS),
      .WIDTH(ROW_DATA_W)
  ) u_rows (
      .clk          (clk),
      .write_enable (result.write),
      .write_address(result.slot),
      .write_data   ('0),
      .read_enable  (row_read),
      .read_address (row_read_slot),
      .read_data    (stored_data)
  );

  assign row_valid          = result.write;
  assign row_slot           = result.slot;
  assign row_rank_deficient = result.rank_deficient;

  // Unpack the row as the step does
  assign row_perm           = stored_data[ROW_DATA_W-1-:LAYER_W];
  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      row_r_re[layer] = stored_data[(2*layer+0)*QR_W+:QR_W];
      row_r_im[layer] = stored_data[(2*layer+1)*QR_W+:QR_W];
    end
    for (int q = 0; q < NR; q++) begin
      row_q_re[q] = stored_data[(2*(NT_MAX+q)+0)*QR_W+:QR_W];
      row_q_im[q] = stored_data[(2*(NT_MAX+q)+1)*QR_W+:QR_W];
    end
  end

  // Tie the outputs towards the norm unit shell and the other step shells
  assign fetch_valid    = 1'b0;
  assign fetch_slot     = '0;
  assign fetch_column   = '0;
  assign next_valid     = 1'b0;
  assign next_slot      = '0;
  assign next_layers    = '0;
  assign next_extension = '0;
  assign next_taken     = '0;

  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      next_norm[layer] = '0;
    end
    for (int row = 0; row < NR; row++) begin
      serve_re[row] = '0;
      serve_im[row] = '0;
    end
  end

endmodule
