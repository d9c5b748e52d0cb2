// Abort flush and RE buffer room, between the DMA and ingest

interface pmd_flush_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Beats or reads of an aborted job are still on their way to ingest
  logic                       busy;

  // Free RE slots in the RE buffer, a cycle old
  logic [         RE_BUF_W:0] re_room;

  // Groups that ingest holds on their way to the QRD, a cycle old
  logic [CHANNELS_HELD_W-1:0] channels_held;

  modport dma(output busy, input re_room, input channels_held);

  modport ingest(input busy, output re_room, output channels_held);

  modport monitor(input busy, input re_room, input channels_held);

endinterface
