// DMA write data buffer ports

interface pmd_dma_buffer_if #(
    parameter int unsigned WORDS = 64
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  localparam int unsigned ADDRESS_W = $clog2(WORDS);
  localparam int unsigned POINTER_W = ADDRESS_W + 1;

  logic                  write_enable;
  logic [ ADDRESS_W-1:0] write_address;
  logic [AXI_DATA_W-1:0] write_data;
  logic                  read_enable;
  logic [ ADDRESS_W-1:0] read_address;
  logic [AXI_DATA_W-1:0] read_data;

  // Words written and words read out, modulo twice the depth
  logic [ POINTER_W-1:0] write_pointer;
  logic [ POINTER_W-1:0] read_pointer;

  // Word count at the end of each closed group, in group order
  logic                  end_valid;
  logic [ POINTER_W-1:0] end_pointer;

  modport writer(
      output write_enable,
      output write_address,
      output write_data,
      output write_pointer,
      output end_valid,
      output end_pointer,
      input read_pointer
  );

  modport reader(
      output read_enable,
      output read_address,
      input read_data,
      input write_pointer,
      input end_valid,
      input end_pointer,
      output read_pointer
  );

  modport ram(
      input write_enable,
      input write_address,
      input write_data,
      input read_enable,
      input read_address,
      output read_data
  );

endinterface
