// Group information broadcast at context allocation

interface pmd_grp_info_if #(
    parameter int unsigned NT_MAX = 4
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  logic                   valid;
  logic [      CTX_W-1:0] ctx;
  logic [     SLOT_W-1:0] slot;
  logic [   JOB_ID_W-1:0] job_id;
  logic [GROUP_IDX_W-1:0] group_index;
  logic                   job_last;
  logic                   malformed;
  logic                   bus_error;
  logic [            3:0] layers;
  mod_e                   modulation;
  logic [        K_W-1:0] k;
  logic [     GAIN_W-1:0] gain;
  logic [     CLIP_W-1:0] clip;
  logic [ RE_COUNT_W-1:0] re_count;
  logic [      EXP_W-1:0] exponent;
  logic [   IN_SAT_W-1:0] input_sat_count;
  logic                   sigma_zero;
  logic                   input_sat;
  logic [     NT_MAX-1:0] zero_layer;

  modport source(
      output valid,
      output ctx,
      output slot,
      output job_id,
      output group_index,
      output job_last,
      output malformed,
      output bus_error,
      output layers,
      output modulation,
      output k,
      output gain,
      output clip,
      output re_count,
      output exponent,
      output input_sat_count,
      output sigma_zero,
      output input_sat,
      output zero_layer
  );

  modport sink(
      input valid,
      input ctx,
      input slot,
      input job_id,
      input group_index,
      input job_last,
      input malformed,
      input bus_error,
      input layers,
      input modulation,
      input k,
      input gain,
      input clip,
      input re_count,
      input exponent,
      input input_sat_count,
      input sigma_zero,
      input input_sat,
      input zero_layer
  );

endinterface
