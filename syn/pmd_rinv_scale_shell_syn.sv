// R inversion scale shell for layout

// This file defines pmd_rinv_scale in place of the RTL module, so that a layout of pmd_rinv
// holds the R inversion's own logic without its scale unit, which is laid out on its own.
// List it instead of rtl/pmd_rinv_scale.sv. The shell folds its inputs and drives the
// reciprocal request, done and the saturation flag from a chain that the fold feeds, as the
// scale unit drives them from its own flops. The row energies come from the back
// substitution shell, and the scales go straight to the parameter port, so both are left out.

module pmd_rinv_scale
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX  = 4,
    parameter  int unsigned NOISE_W = 19,
    localparam int unsigned LAYER_W = $clog2(NT_MAX)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic                            kbest,
    input  logic        [              3:0] layers,
    input  logic        [   RINV_ACC_W-1:0] row_energy       [NT_MAX],
    input  logic        [      NOISE_W-1:0] noise_power,
    input  logic                            sigma_positive,
    input  logic        [              5:0] energy,
    input  logic        [    RECIP_Z_W-1:0] kbest_scale,
    input  logic signed [SCALE_SHIFT_W-1:0] kbest_scale_shift,
    output logic                            request_valid,
    output logic        [   RECIP_IN_W-1:0] request_value,
    output logic        [      LAYER_W-1:0] request_index,
    input  logic                            request_grant,
    input  logic                            result_valid,
    input  logic        [      LAYER_W-1:0] result_index,
    input  logic        [    RECIP_Z_W-1:0] result_z,
    input  logic        [  RECIP_POS_W-1:0] result_position,
    input  logic                            result_saturated,
    output logic                            done,
    output logic                            saturated,
    output logic        [       BETA_W-1:0] beta             [NT_MAX],
    output logic        [    RECIP_Z_W-1:0] scale            [NT_MAX],
    output logic signed [SCALE_SHIFT_W-1:0] scale_shift      [NT_MAX]
);

  localparam int unsigned SHELL_W = 4;

  typedef struct packed {
    logic                     start;
    logic                     kbest;
    logic [3:0]               layers;
    logic [NOISE_W-1:0]       noise_power;
    logic                     sigma_positive;
    logic [5:0]               energy;
    logic [RECIP_Z_W-1:0]     kbest_scale;
    logic [SCALE_SHIFT_W-1:0] kbest_scale_shift;
    logic                     request_grant;
    logic                     result_valid;
    logic [LAYER_W-1:0]       result_index;
    logic [RECIP_Z_W-1:0]     result_z;
    logic [RECIP_POS_W-1:0]   result_position;
    logic                     result_saturated;
  } taken_t;

  typedef struct packed {
    logic                  request_valid;
    logic [RECIP_IN_W-1:0] request_value;
    logic [LAYER_W-1:0]    request_index;
    logic                  done;
    logic                  saturated;
  } driven_t;

  logic    [        SHELL_W-1:0] folded;
  logic    [$bits(driven_t)-1:0] chain;
  driven_t                       driven;

  // Take the inputs into flops and fold them
  pmd_observe_syn #(
      .WIDTH    ($bits(taken_t)),
      .OBSERVE_W(SHELL_W)
  ) u_observe (
      .clk(clk),
      .bits(taken_t
'{
          start: start,
          kbest: kbest,
          layers: layers,
          noise_power: noise_power,
          sigma_positive: sigma_positive,
          energy: energy,
          kbest_scale: kbest_scale,
          kbest_scale_shift: kbest_scale_shift,
          request_grant: request_grant,
          result_valid: result_valid,
          result_index: result_index,
          result_z: result_z,
          result_position: result_position,
          result_saturated: result_saturated
      }
      ),
      .observe(folded)
  );

  // Drive the request and the flags from flops
  pmd_load_chain_syn #(
      .WIDTH ($bits(driven_t)),
      .LOAD_W(SHELL_W)
  ) u_load (
      .clk      (clk),
      .load_data(folded),
      .chain    (chain)
  );

  assign driven        = driven_t'(chain);
  assign request_valid = driven.request_valid;
  assign request_value = driven.request_value;
  assign request_index = driven.request_index;
  assign done          = driven.done;
  assign saturated     = driven.saturated;

  // Tie the scales, which no logic of the R inversion reads
  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      beta[layer]        = '0;
      scale[layer]       = '0;
      scale_shift[layer] = '0;
    end
  end

endmodule
