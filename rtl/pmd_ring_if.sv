// Descriptor ring registers to the DMA

interface pmd_ring_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Ring set-up from firmware
  logic                  enable;
  logic [AXI_ADDR_W-1:0] base;
  logic [           8:0] size;
  logic [           8:0] tail;
  logic                  halted;

  // Ring progress from the DMA, halt as a one-cycle pulse
  logic [           8:0] head;
  logic                  halt;

  modport regs(
      output enable,
      output base,
      output size,
      output tail,
      output halted,
      input head,
      input halt
  );

  modport dma(
      input enable,
      input base,
      input size,
      input tail,
      input halted,
      output head,
      output halt
  );

endinterface
