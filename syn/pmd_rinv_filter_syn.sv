// R inversion filter layout wrapper

module pmd_rinv_filter_syn
  import pmd_pkg::*;
#(
    parameter  int unsigned NR     = NR_HS,
    parameter  int unsigned NT_MAX = NT_MAX_HS,
    localparam int unsigned UPPER  = NT_MAX * (NT_MAX + 1) / 2,
    localparam int unsigned STRICT = NT_MAX * (NT_MAX - 1) / 2,
    localparam int unsigned TAPS   = NT_MAX * NR
) (
    input logic clk,
    input logic rst_n,

    // Group from the inverse stage
    input logic                     start,
    input logic                     skip,
    input logic [ UPPER*RINV_W-1:0] rinv_re,
    input logic [STRICT*RINV_W-1:0] rinv_im,
    input logic [    TAPS*QR_W-1:0] q_re,
    input logic [    TAPS*QR_W-1:0] q_im,

    // Filter to the parameter bus
    output logic                done,
    output logic [TAPS*F_W-1:0] f_re,
    output logic [TAPS*F_W-1:0] f_im
);

  logic                     held_start;
  logic                     held_skip;
  logic signed [RINV_W-1:0] held_rinv_re[NT_MAX][NT_MAX];
  logic signed [RINV_W-1:0] held_rinv_im[NT_MAX][NT_MAX];
  logic signed [  QR_W-1:0] held_q_re   [NT_MAX][    NR];
  logic signed [  QR_W-1:0] held_q_im   [NT_MAX][    NR];

  logic                     filter_done;
  logic signed [   F_W-1:0] filter_f_re [NT_MAX][    NR];
  logic signed [   F_W-1:0] filter_f_im [NT_MAX][    NR];

  // Place an entry of the upper triangle, diagonal included, or above the diagonal only
  function automatic int unsigned upper_entry(int unsigned row, int unsigned column);
    return row * (2 * NT_MAX - row - 1) / 2 + column;
  endfunction

  function automatic int unsigned strict_entry(int unsigned row, int unsigned column);
    return row * (2 * NT_MAX - row - 1) / 2 + column - row - 1;
  endfunction

  // Register the inputs, as the inverse stage and the back substitution drive them
  // The back substitution holds the inverse at zero below the diagonal and its diagonal real.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_start <= 1'b0;
    end else begin
      held_start <= start;
    end
    held_skip <= skip;
    for (int row = 0; row < NT_MAX; row++) begin
      for (int column = 0; column < NT_MAX; column++) begin
        if (column >= row) begin
          held_rinv_re[row][column] <= rinv_re[upper_entry(row, column)*RINV_W+:RINV_W];
        end else begin
          held_rinv_re[row][column] <= '0;
        end
        if (column > row) begin
          held_rinv_im[row][column] <= rinv_im[strict_entry(row, column)*RINV_W+:RINV_W];
        end else begin
          held_rinv_im[row][column] <= '0;
        end
      end
      for (int antenna = 0; antenna < NR; antenna++) begin
        held_q_re[row][antenna] <= q_re[(row*NR+antenna)*QR_W+:QR_W];
        held_q_im[row][antenna] <= q_im[(row*NR+antenna)*QR_W+:QR_W];
      end
    end
  end

  pmd_rinv_filter #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_filter (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (held_start),
      .skip   (held_skip),
      .rinv_re(held_rinv_re),
      .rinv_im(held_rinv_im),
      .q_re   (held_q_re),
      .q_im   (held_q_im),
      .done   (filter_done),
      .f_re   (filter_f_re),
      .f_im   (filter_f_im)
  );

  // Register the outputs, as the filter stage and the parameter bus take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= filter_done;
    end
    for (int row = 0; row < NT_MAX; row++) begin
      for (int antenna = 0; antenna < NR; antenna++) begin
        f_re[(row*NR+antenna)*F_W+:F_W] <= filter_f_re[row][antenna];
        f_im[(row*NR+antenna)*F_W+:F_W] <= filter_f_im[row][antenna];
      end
    end
  end

endmodule
