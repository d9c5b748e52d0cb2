// DMA read data routed by ID

interface pmd_dma_r_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // error marks an SLVERR or DECERR beat
  logic                  valid;
  logic [AXI_DATA_W-1:0] data;
  logic                  error;
  logic                  last;

  modport source(output valid, output data, output error, output last);

  modport sink(input valid, input data, input error, input last);

endinterface
