// Descriptor ring registers to the DMA

interface pmd_ring_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Ring set-up from firmware
  logic                                    enable;
  logic [  AXI_ADDR_W-1:0]                 base;
  logic [RING_INDEX_W-1:0]                 size;
  logic [RING_INDEX_W-1:0]                 tail;
  logic                                    halted;

  // RING_HEAD back to zero on a write of the base or size
  logic                                    head_clear;

  // Ring progress from the DMA, halt as a one-cycle pulse
  // busy covers a descriptor read in flight and a fetched descriptor waiting for a slot.
  logic [RING_INDEX_W-1:0]                 head;
  logic                                    halt;
  logic                                    busy;

  // Descriptor fetched from the ring, entered as a submit would be
  // submit_image is held with submit_valid until submit_accept. An APB
  // submit in the same cycle goes first and the ring descriptor waits.
  logic                                    slot_free;
  logic                                    submit_valid;
  logic [  DESC_WORDS-1:0][APB_DATA_W-1:0] submit_image;
  logic                                    submit_accept;

  modport regs(
      output enable,
      output base,
      output size,
      output tail,
      output halted,
      output head_clear,
      output slot_free,
      output submit_accept,
      input head,
      input halt,
      input busy,
      input submit_valid,
      input submit_image
  );

  modport dma(
      input enable,
      input base,
      input size,
      input tail,
      input halted,
      input head_clear,
      input slot_free,
      input submit_accept,
      output head,
      output halt,
      output busy,
      output submit_valid,
      output submit_image
  );

endinterface
