// R inversion back substitution layout wrapper

module pmd_rinv_backsub_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS,
    localparam int unsigned UPPER = NT_MAX * (NT_MAX + 1) / 2,
    localparam int unsigned STRICT = NT_MAX * (NT_MAX - 1) / 2,
    localparam int unsigned DIAG_INV_W = RINV_W - 1,
    localparam int unsigned DIAG_ENERGY_W = 2 * DIAG_INV_W
) (
    input logic clk,
    input logic rst_n,

    // Group from the prep stage
    input logic                            start,
    input logic                            skip,
    input logic [          UPPER*QR_W-1:0] r_re,
    input logic [          UPPER*QR_W-1:0] r_im,
    input logic [    NT_MAX*RECIP_Z_W-1:0] z,
    input logic [  NT_MAX*RECIP_POS_W-1:0] position,
    input logic [   NT_MAX*DIAG_INV_W-1:0] diag,
    input logic [NT_MAX*DIAG_ENERGY_W-1:0] diag_energy,

    // Inverse to the filter and row energy to the scale
    output logic                         done,
    output logic [     UPPER*RINV_W-1:0] rinv_re,
    output logic [    STRICT*RINV_W-1:0] rinv_im,
    output logic [NT_MAX*RINV_ACC_W-1:0] row_energy
);

  logic                          held_start;
  logic                          held_skip;
  logic signed [       QR_W-1:0] held_r_re         [NT_MAX] [NT_MAX];
  logic signed [       QR_W-1:0] held_r_im         [NT_MAX] [NT_MAX];
  logic        [  RECIP_Z_W-1:0] held_z            [NT_MAX];
  logic        [RECIP_POS_W-1:0] held_position     [NT_MAX];
  logic        [ DIAG_INV_W-1:0] held_diag         [NT_MAX];
  logic        [ RINV_ACC_W-1:0] held_diag_energy  [NT_MAX];

  logic                          backsub_done;
  logic signed [     RINV_W-1:0] backsub_rinv_re   [NT_MAX] [NT_MAX];
  logic signed [     RINV_W-1:0] backsub_rinv_im   [NT_MAX] [NT_MAX];
  logic        [ RINV_ACC_W-1:0] backsub_row_energy[NT_MAX];

  // Place an entry of the upper triangle, diagonal included, or above the diagonal only
  function automatic int unsigned upper_entry(int unsigned row, int unsigned column);
    return row * (2 * NT_MAX - row - 1) / 2 + column;
  endfunction

  function automatic int unsigned strict_entry(int unsigned row, int unsigned column);
    return row * (2 * NT_MAX - row - 1) / 2 + column - row - 1;
  endfunction

  // Register the inputs, as the prep stage drives them, with R zero below the diagonal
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
          held_r_re[row][column] <= r_re[upper_entry(row, column)*QR_W+:QR_W];
          held_r_im[row][column] <= r_im[upper_entry(row, column)*QR_W+:QR_W];
        end else begin
          held_r_re[row][column] <= '0;
          held_r_im[row][column] <= '0;
        end
      end
      held_z[row]           <= z[row*RECIP_Z_W+:RECIP_Z_W];
      held_position[row]    <= position[row*RECIP_POS_W+:RECIP_POS_W];
      held_diag[row]        <= diag[row*DIAG_INV_W+:DIAG_INV_W];
      held_diag_energy[row] <= RINV_ACC_W'(diag_energy[row*DIAG_ENERGY_W+:DIAG_ENERGY_W]);
    end
  end

  pmd_rinv_backsub #(
      .NT_MAX(NT_MAX)
  ) u_backsub (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (held_start),
      .skip       (held_skip),
      .r_re       (held_r_re),
      .r_im       (held_r_im),
      .z          (held_z),
      .position   (held_position),
      .diag       (held_diag),
      .diag_energy(held_diag_energy),
      .done       (backsub_done),
      .rinv_re    (backsub_rinv_re),
      .rinv_im    (backsub_rinv_im),
      .row_energy (backsub_row_energy)
  );

  // Register the outputs, as the inverse stage, the filter and the scale take them
  // Below the diagonal the inverse is zero, and its diagonal is real, so only the rest leaves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= backsub_done;
    end
    for (int row = 0; row < NT_MAX; row++) begin
      for (int column = row; column < NT_MAX; column++) begin
        rinv_re[upper_entry(row, column)*RINV_W+:RINV_W] <= backsub_rinv_re[row][column];
        if (column > row) begin
          rinv_im[strict_entry(row, column)*RINV_W+:RINV_W] <= backsub_rinv_im[row][column];
        end
      end
      row_energy[row*RINV_ACC_W+:RINV_ACC_W] <= backsub_row_energy[row];
    end
  end

endmodule
