// Group parameters broadcast when a context becomes ready

// Broadcasts are at least NT_MAX cycles apart, because the engine writes one
// row of F per cycle. Fields that the group's detector does not use, and
// entries for layers at and above the group's layers, are zero. Every storing
// unit writes its context copy with its own bit of store, which is asserted in
// the cycle of valid. The fields hold in that cycle and in the one after it.

interface pmd_grp_param_if #(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  localparam int unsigned LAYER_W = $clog2(NT_MAX);

  logic                                 valid;
  logic        [  PARAM_UNITS-1:0]      store;
  logic        [        CTX_W-1:0]      ctx;
  logic                                 kbest;
  logic                                 rank_deficient;
  logic                                 recip_sat;

  // Matrix-vector engine
  logic signed [          F_W-1:0]      f_re           [NT_MAX] [    NR];
  logic signed [          F_W-1:0]      f_im           [NT_MAX] [    NR];
  logic        [  MVE_SHIFT_W-1:0]      mve_shift;

  // Layer order and LLR scales
  logic        [      LAYER_W-1:0]      perm           [NT_MAX];
  logic        [       BETA_W-1:0]      beta           [NT_MAX];
  logic        [    RECIP_Z_W-1:0]      scale          [NT_MAX];
  logic signed [SCALE_SHIFT_W-1:0]      scale_shift    [NT_MAX];

  // K-best tree
  logic signed [       KB_R_W-1:0]      kb_r_re        [NT_MAX] [NT_MAX];
  logic signed [       KB_R_W-1:0]      kb_r_im        [NT_MAX] [NT_MAX];
  logic        [  PED_SHIFT_W-1:0]      ped_shift;

  // Bit labels captured for the group
  logic        [      PAM_MAX-1:0][3:0] axis_label;
  logic        [        Q_MAX-1:0][3:0] bit_map;

  modport source(
      output valid,
      output store,
      output ctx,
      output kbest,
      output rank_deficient,
      output recip_sat,
      output f_re,
      output f_im,
      output mve_shift,
      output perm,
      output beta,
      output scale,
      output scale_shift,
      output kb_r_re,
      output kb_r_im,
      output ped_shift,
      output axis_label,
      output bit_map
  );

  modport sink(
      input valid,
      input store,
      input ctx,
      input kbest,
      input rank_deficient,
      input recip_sat,
      input f_re,
      input f_im,
      input mve_shift,
      input perm,
      input beta,
      input scale,
      input scale_shift,
      input kb_r_re,
      input kb_r_im,
      input ped_shift,
      input axis_label,
      input bit_map
  );

endinterface
