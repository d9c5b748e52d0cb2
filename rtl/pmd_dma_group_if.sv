// DMA write group events

interface pmd_dma_group_if #(
    parameter int unsigned GROUPS = 4
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // Free entry for the next group
  logic                   alloc_ready;
  logic [    GROUP_W-1:0] alloc_entry;

  // Group opened by its first beat
  logic                   open_valid;
  logic [    GROUP_W-1:0] open_entry;
  logic [     SLOT_W-1:0] open_slot;
  logic [GROUP_IDX_W-1:0] open_index;

  // Group closed by its status beat, which may still be offered
  logic                   close_valid;
  logic [    GROUP_W-1:0] close_entry;
  logic [     AXIS_W-1:0] close_word;

  // Status beat taken from the core
  logic                   accept_valid;
  logic [    GROUP_W-1:0] accept_entry;

  // Group addresses, in group order
  logic                   address_valid;
  logic [    GROUP_W-1:0] address_entry;
  logic [ AXI_ADDR_W-1:0] address_data;
  logic [ AXI_ADDR_W-1:0] address_block;

  // Status block of each entry in memory
  logic [     GROUPS-1:0] block_done;

  // Job ID of each slot
  logic [   JOB_ID_W-1:0] slot_job_id   [SLOTS];

  modport pack(
      input alloc_ready,
      input alloc_entry,
      output open_valid,
      output open_entry,
      output open_slot,
      output open_index,
      output close_valid,
      output close_entry,
      output close_word,
      output accept_valid,
      output accept_entry,
      output address_valid,
      output address_entry,
      output address_data,
      output address_block,
      input block_done,
      output slot_job_id
  );

  modport burst(input address_valid, input address_entry, input address_data);

  modport track(
      output alloc_ready,
      output alloc_entry,
      input open_valid,
      input open_entry,
      input open_slot,
      input open_index,
      input close_valid,
      input close_entry,
      input close_word,
      input accept_valid,
      input accept_entry,
      input address_valid,
      input address_entry,
      input address_block,
      output block_done,
      input slot_job_id
  );

  modport monitor(
      input alloc_ready,
      input alloc_entry,
      input open_valid,
      input open_entry,
      input open_slot,
      input open_index,
      input close_valid,
      input close_entry,
      input close_word,
      input accept_valid,
      input accept_entry,
      input address_valid,
      input address_entry,
      input address_data,
      input address_block,
      input block_done,
      input slot_job_id
  );

endinterface
