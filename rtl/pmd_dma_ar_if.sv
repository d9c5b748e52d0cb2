// DMA read request to the AR arbiter

interface pmd_dma_ar_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // valid is held with addr and len until ready, as on the AXI channel
  logic                  valid;
  logic                  ready;
  logic [AXI_ADDR_W-1:0] addr;
  logic [           7:0] len;

  modport requester(output valid, output addr, output len, input ready);

  modport arbiter(input valid, input addr, input len, output ready);

  modport monitor(input valid, input ready, input addr, input len);

endinterface
