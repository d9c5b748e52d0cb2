// RE buffer, ingest to RE issue

interface pmd_rebuf_if #(
    parameter int unsigned NR = 4
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // One bank per 64-bit beat of an RE
  localparam int unsigned LANES = NR / 2;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  // Write port, one beat per cycle
  logic                write_enable;
  logic [RE_BUF_W-1:0] write_address;
  logic [  LANE_W-1:0] write_lane;
  logic [  AXIS_W-1:0] write_data;

  // Slot pointers with a wrap bit
  logic [  RE_BUF_W:0] commit_pointer;
  logic [  RE_BUF_W:0] read_pointer;

  modport ingest(
      output write_enable,
      output write_address,
      output write_lane,
      output write_data,
      output commit_pointer,
      input read_pointer
  );

  modport issue(
      input write_enable,
      input write_address,
      input write_lane,
      input write_data,
      input commit_pointer,
      output read_pointer
  );

  modport monitor(
      input write_enable,
      input write_address,
      input write_lane,
      input write_data,
      input commit_pointer,
      input read_pointer
  );

endinterface
