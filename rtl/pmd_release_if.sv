// Context and reorder-buffer release from the packer

interface pmd_release_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Context freed after its status beat left, in allocation order
  logic ctx_free;

  // Reorder-buffer entry drained
  logic rob_free;

  modport source(output ctx_free, output rob_free);

  modport sink(input ctx_free, input rob_free);

endinterface
