// QRD norm unit shell for layout

// This file defines pmd_qrd_norm in place of the RTL module, so that a layout of pmd_qrd
// holds the QRD's own logic without its norm unit. List it instead of rtl/pmd_qrd_norm.sv.
// The shell takes the inputs that the QRD's own logic drives into flops and folds them into
// a short chain, which drives the outputs that the QRD's own logic reads. Outputs that only
// reach the column step shells are tied low.

module pmd_qrd_norm
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned GROUP_SLOTS = 16,
    localparam int unsigned GROUP_SLOT_W = $clog2(GROUP_SLOTS),
    localparam int unsigned COLUMNS = NT_MAX + NR,
    localparam int unsigned COLUMN_W = $clog2(COLUMNS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic        [             3:0] in_layers,
    input  logic        [   SIGMA_E_W-1:0] in_sigma_e,
    input  logic signed [        QR_W-1:0] in_h_re   [NR][NT_MAX],
    input  logic signed [        QR_W-1:0] in_h_im   [NR][NT_MAX],
    input  logic                           slot_free,
    input  logic        [GROUP_SLOT_W-1:0] slot,
    output logic                           accept,

    output logic                    start_valid,
    output logic [GROUP_SLOT_W-1:0] start_slot,
    output logic [             3:0] start_layers,
    output logic [ EXTENSION_W-1:0] start_extension,
    output logic [      NORM_W-1:0] start_norm     [NT_MAX],

    input  logic                        serve_valid,
    input  logic        [ COLUMN_W-1:0] serve_column,
    output logic signed [QR_WORK_W-1:0] serve_re    [NR],
    output logic signed [QR_WORK_W-1:0] serve_im    [NR]
);

  localparam int unsigned SHELL_W = 4;
  localparam int unsigned TAKEN_W = GROUP_SLOT_W + 2;

  logic [SHELL_W-1:0] folded;
  logic [        1:0] driven;

  // Fold the inputs from the QRD's own logic
  pmd_observe_syn #(
      .WIDTH    (TAKEN_W),
      .OBSERVE_W(SHELL_W)
  ) u_observe (
      .clk    (clk),
      .bits   ({in_valid, slot_free, slot}),
      .observe(folded)
  );

  // Drive the handshakes that the QRD's own logic reads
  pmd_load_chain_syn #(
      .WIDTH (2),
      .LOAD_W(SHELL_W)
  ) u_load (
      .clk      (clk),
      .load_data(folded),
      .chain    (driven)
  );

  assign in_ready = driven[0];
  assign accept = driven[1];

  // Tie the outputs towards the column step shells
  assign start_valid = 1'b0;
  assign start_slot = '0;
  assign start_layers = '0;
  assign start_extension = '0;

  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      start_norm[layer] = '0;
    end
    for (int row = 0; row < NR; row++) begin
      serve_re[row] = '0;
      serve_im[row] = '0;
    end
  end

endmodule
