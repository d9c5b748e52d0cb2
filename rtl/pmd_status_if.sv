// Group status towards the job queue

interface pmd_status_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // One pulse per group, in group order, once its status has left the block
  logic                       valid;
  logic      [    SLOT_W-1:0] slot;
  grp_code_e                  code;
  logic                       job_last;
  logic                       kbest;
  logic      [RE_COUNT_W-1:0] re_count;

  // Slots with a group whose status beat has left the core but not yet the block
  logic      [     SLOTS-1:0] pending;

  modport source(
      output valid,
      output slot,
      output code,
      output job_last,
      output kbest,
      output re_count,
      output pending
  );

  modport sink(
      input valid,
      input slot,
      input code,
      input job_last,
      input kbest,
      input re_count,
      input pending
  );

endinterface
