// Group status towards the job queue

interface pmd_status_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // One pulse in the cycle after each group status beat handshake
  logic                       valid;
  logic      [    SLOT_W-1:0] slot;
  grp_code_e                  code;
  logic                       job_last;
  logic                       kbest;
  logic      [RE_COUNT_W-1:0] re_count;

  modport source(
      output valid,
      output slot,
      output code,
      output job_last,
      output kbest,
      output re_count
  );

  modport sink(input valid, input slot, input code, input job_last, input kbest, input re_count);

endinterface
