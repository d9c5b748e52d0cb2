// Fault event towards the capture register

interface pmd_fault_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  logic                          valid;
  fault_code_e                   code;
  logic        [   JOB_ID_W-1:0] job_id;
  logic        [GROUP_IDX_W-1:0] group_index;

  modport source(output valid, output code, output job_id, output group_index);

  modport sink(input valid, input code, input job_id, input group_index);

endinterface
