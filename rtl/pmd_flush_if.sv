// Abort flush, DMA to ingest

interface pmd_flush_if (
    input logic clk,
    input logic rst_n
);

  // Beats or reads of an aborted job are still on their way to ingest
  logic busy;

  modport dma(output busy);

  modport ingest(input busy);

  modport monitor(input busy);

endinterface
