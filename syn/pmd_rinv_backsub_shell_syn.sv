// R inversion back substitution shell for layout

// This file defines pmd_rinv_backsub in place of the RTL module, so that a layout of pmd_rinv
// holds the R inversion's own logic without its back substitution, which is laid out on its
// own. List it instead of rtl/pmd_rinv_backsub.sv. The shell folds its inputs, which leave
// flops of the prep stage, and drives done from a chain that the fold feeds. The inverse and
// the row energies reach only the filter and scale shells, so they are tied low.

module pmd_rinv_backsub
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          skip,
    input  logic signed [       QR_W-1:0] r_re       [NT_MAX][NT_MAX],
    input  logic signed [       QR_W-1:0] r_im       [NT_MAX][NT_MAX],
    input  logic        [  RECIP_Z_W-1:0] z          [NT_MAX],
    input  logic        [RECIP_POS_W-1:0] position   [NT_MAX],
    input  logic        [     RINV_W-2:0] diag       [NT_MAX],
    input  logic        [ RINV_ACC_W-1:0] diag_energy[NT_MAX],
    output logic                          done,
    output logic signed [     RINV_W-1:0] rinv_re    [NT_MAX][NT_MAX],
    output logic signed [     RINV_W-1:0] rinv_im    [NT_MAX][NT_MAX],
    output logic        [ RINV_ACC_W-1:0] row_energy [NT_MAX]
);

  localparam int unsigned SHELL_W = 4;

  typedef struct packed {
    logic                                    start;
    logic                                    skip;
    logic [NT_MAX-1:0][NT_MAX-1:0][QR_W-1:0] r_re;
    logic [NT_MAX-1:0][NT_MAX-1:0][QR_W-1:0] r_im;
    logic [NT_MAX-1:0][RECIP_Z_W-1:0]        z;
    logic [NT_MAX-1:0][RECIP_POS_W-1:0]      position;
    logic [NT_MAX-1:0][RINV_W-2:0]           diag;
    logic [NT_MAX-1:0][RINV_ACC_W-1:0]       diag_energy;
  } taken_t;

  taken_t               taken;
  logic   [SHELL_W-1:0] folded;

  // Fold the inputs
  always_comb begin
    taken.start = start;
    taken.skip  = skip;
    for (int row = 0; row < NT_MAX; row++) begin
      for (int column = 0; column < NT_MAX; column++) begin
        taken.r_re[row][column] = r_re[row][column];
        taken.r_im[row][column] = r_im[row][column];
      end
      taken.z[row]           = z[row];
      taken.position[row]    = position[row];
      taken.diag[row]        = diag[row];
      taken.diag_energy[row] = diag_energy[row];
    end
  end

  pmd_observe_syn #(
      .WIDTH    ($bits(taken_t)),
      .OBSERVE_W(SHELL_W),
      .CAPTURE  (1'b0)
  ) u_observe (
      .clk    (clk),
      .bits   (taken),
      .observe(folded)
  );

  // Drive done from a flop
  pmd_load_chain_syn #(
      .WIDTH (1),
      .LOAD_W(SHELL_W)
  ) u_load (
      .clk      (clk),
      .load_data(folded),
      .chain    (done)
  );

  // Tie the outputs towards the filter and scale shells
  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      for (int column = 0; column < NT_MAX; column++) begin
        rinv_re[row][column] = '0;
        rinv_im[row][column] = '0;
      end
      row_energy[row] = '0;
    end
  end

endmodule
