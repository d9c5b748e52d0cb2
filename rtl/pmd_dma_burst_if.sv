// DMA write bursts and responses

interface pmd_dma_burst_if #(
    parameter int unsigned GROUPS = 4
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // Every LLR burst of a group formed, with the running burst count
  logic                            formed_valid;
  logic [             GROUP_W-1:0] formed_entry;
  logic [DMA_WRITE_SEQUENCE_W-1:0] formed_count;

  // Status block request
  logic                            block_valid;
  logic                            block_ready;
  logic [             GROUP_W-1:0] block_entry;
  logic [          AXI_ADDR_W-1:0] block_address;
  logic [              AXIS_W-1:0] block_word;

  // Burst address taken by the slave
  logic                            issue_valid;
  logic                            issue_block;
  logic [             GROUP_W-1:0] issue_entry;

  // Write response of the oldest burst
  logic                            response_valid;
  logic                            response_error;

  modport burst(
      output formed_valid,
      output formed_entry,
      output formed_count,
      input block_valid,
      output block_ready,
      input block_entry,
      input block_address,
      input block_word,
      output issue_valid,
      output issue_block,
      output issue_entry,
      output response_valid,
      output response_error
  );

  modport track(
      input formed_valid,
      input formed_entry,
      input formed_count,
      output block_valid,
      input block_ready,
      output block_entry,
      output block_address,
      output block_word,
      input issue_valid,
      input issue_block,
      input issue_entry,
      input response_valid,
      input response_error
  );

  modport monitor(
      input formed_valid,
      input formed_entry,
      input formed_count,
      input block_valid,
      input block_ready,
      input block_entry,
      input block_address,
      input block_word,
      input issue_valid,
      input issue_block,
      input issue_entry,
      input response_valid,
      input response_error
  );

endinterface
