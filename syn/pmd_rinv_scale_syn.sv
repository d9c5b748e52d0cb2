// R inversion scale layout wrapper

module pmd_rinv_scale_syn
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX  = NT_MAX_HS,
    parameter  int unsigned NOISE_W = 2 * (BETA_FRAC + 2) - BETA_FRAC - 1,
    localparam int unsigned LAYER_W = $clog2(NT_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Group from the back substitution
    input logic                                start,
    input logic                                kbest,
    input logic        [                  3:0] layers,
    input logic        [NT_MAX*RINV_ACC_W-1:0] row_energy,
    input logic        [          NOISE_W-1:0] noise_power,
    input logic                                sigma_positive,
    input logic        [                  5:0] energy,
    input logic        [        RECIP_Z_W-1:0] kbest_scale,
    input logic signed [    SCALE_SHIFT_W-1:0] kbest_scale_shift,

    // Shared reciprocal unit
    output logic                   request_valid,
    output logic [ RECIP_IN_W-1:0] request_value,
    output logic [    LAYER_W-1:0] request_index,
    input  logic                   request_grant,
    input  logic                   result_valid,
    input  logic [    LAYER_W-1:0] result_index,
    input  logic [  RECIP_Z_W-1:0] result_z,
    input  logic [RECIP_POS_W-1:0] result_position,
    input  logic                   result_saturated,

    // Group parameters
    output logic                            done,
    output logic                            saturated,
    output logic [       NT_MAX*BETA_W-1:0] beta,
    output logic [    NT_MAX*RECIP_Z_W-1:0] scale,
    output logic [NT_MAX*SCALE_SHIFT_W-1:0] scale_shift
);

  logic                            held_start;
  logic                            held_kbest;
  logic        [              3:0] held_layers;
  logic        [   RINV_ACC_W-1:0] held_row_energy        [NT_MAX];
  logic        [      NOISE_W-1:0] held_noise_power;
  logic                            held_sigma_positive;
  logic        [              5:0] held_energy;
  logic        [    RECIP_Z_W-1:0] held_kbest_scale;
  logic signed [SCALE_SHIFT_W-1:0] held_kbest_scale_shift;
  logic                            held_request_grant;
  logic                            held_result_valid;
  logic        [      LAYER_W-1:0] held_result_index;
  logic        [    RECIP_Z_W-1:0] held_result_z;
  logic        [  RECIP_POS_W-1:0] held_result_position;
  logic                            held_result_saturated;

  logic                            scale_request_valid;
  logic        [   RECIP_IN_W-1:0] scale_request_value;
  logic        [      LAYER_W-1:0] scale_request_index;
  logic                            scale_done;
  logic                            scale_saturated;
  logic        [       BETA_W-1:0] scale_beta             [NT_MAX];
  logic        [    RECIP_Z_W-1:0] scale_scale            [NT_MAX];
  logic signed [SCALE_SHIFT_W-1:0] scale_scale_shift      [NT_MAX];

  // Register the inputs, as the R inversion and the reciprocal unit drive them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_start        <= 1'b0;
      held_result_valid <= 1'b0;
    end else begin
      held_start        <= start;
      held_result_valid <= result_valid;
    end
    held_kbest             <= kbest;
    held_layers            <= layers;
    held_noise_power       <= noise_power;
    held_sigma_positive    <= sigma_positive;
    held_energy            <= energy;
    held_kbest_scale       <= kbest_scale;
    held_kbest_scale_shift <= kbest_scale_shift;
    held_request_grant     <= request_grant;
    held_result_index      <= result_index;
    held_result_z          <= result_z;
    held_result_position   <= result_position;
    held_result_saturated  <= result_saturated;
    for (int layer = 0; layer < NT_MAX; layer++) begin
      held_row_energy[layer] <= row_energy[layer*RINV_ACC_W+:RINV_ACC_W];
    end
  end

  pmd_rinv_scale #(
      .NT_MAX (NT_MAX),
      .NOISE_W(NOISE_W)
  ) u_scale (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (held_start),
      .kbest            (held_kbest),
      .layers           (held_layers),
      .row_energy       (held_row_energy),
      .noise_power      (held_noise_power),
      .sigma_positive   (held_sigma_positive),
      .energy           (held_energy),
      .kbest_scale      (held_kbest_scale),
      .kbest_scale_shift(held_kbest_scale_shift),
      .request_valid    (scale_request_valid),
      .request_value    (scale_request_value),
      .request_index    (scale_request_index),
      .request_grant    (held_request_grant),
      .result_valid     (held_result_valid),
      .result_index     (held_result_index),
      .result_z         (held_result_z),
      .result_position  (held_result_position),
      .result_saturated (held_result_saturated),
      .done             (scale_done),
      .saturated        (scale_saturated),
      .beta             (scale_beta),
      .scale            (scale_scale),
      .scale_shift      (scale_scale_shift)
  );

  // Register the outputs, as the reciprocal input and the parameter bus take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      done          <= 1'b0;
    end else begin
      request_valid <= scale_request_valid;
      done          <= scale_done;
    end
    request_value <= scale_request_value;
    request_index <= scale_request_index;
    saturated     <= scale_saturated;
    for (int layer = 0; layer < NT_MAX; layer++) begin
      beta[layer*BETA_W+:BETA_W]                      <= scale_beta[layer];
      scale[layer*RECIP_Z_W+:RECIP_Z_W]               <= scale_scale[layer];
      scale_shift[layer*SCALE_SHIFT_W+:SCALE_SHIFT_W] <= scale_scale_shift[layer];
    end
  end

endmodule
