// R inversion filter shell for layout

// This file defines pmd_rinv_filter in place of the RTL module, so that a layout of pmd_rinv
// holds the R inversion's own logic without its filter generation, which is laid out on its
// own. List it instead of rtl/pmd_rinv_filter.sv. The shell folds the inputs that leave flops
// of the inverse stage and drives done from a chain that the fold feeds. The inverse comes
// from the back substitution shell, and the filter goes straight to the parameter port, so
// both are left out.

module pmd_rinv_filter
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     skip,
    input  logic signed [RINV_W-1:0] rinv_re[NT_MAX][NT_MAX],
    input  logic signed [RINV_W-1:0] rinv_im[NT_MAX][NT_MAX],
    input  logic signed [  QR_W-1:0] q_re   [NT_MAX][    NR],
    input  logic signed [  QR_W-1:0] q_im   [NT_MAX][    NR],
    output logic                     done,
    output logic signed [   F_W-1:0] f_re   [NT_MAX][    NR],
    output logic signed [   F_W-1:0] f_im   [NT_MAX][    NR]
);

  localparam int unsigned SHELL_W = 4;

  typedef struct packed {
    logic                                start;
    logic                                skip;
    logic [NT_MAX-1:0][NR-1:0][QR_W-1:0] q_re;
    logic [NT_MAX-1:0][NR-1:0][QR_W-1:0] q_im;
  } taken_t;

  taken_t               taken;
  logic   [SHELL_W-1:0] folded;

  // Fold the inputs
  always_comb begin
    taken.start = start;
    taken.skip  = skip;
    for (int row = 0; row < NT_MAX; row++) begin
      for (int antenna = 0; antenna < NR; antenna++) begin
        taken.q_re[row][antenna] = q_re[row][antenna];
        taken.q_im[row][antenna] = q_im[row][antenna];
      end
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

  // Tie the filter, which no logic of the R inversion reads
  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      for (int antenna = 0; antenna < NR; antenna++) begin
        f_re[row][antenna] = '0;
        f_im[row][antenna] = '0;
      end
    end
  end

endmodule
