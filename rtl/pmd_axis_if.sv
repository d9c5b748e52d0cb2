// AXI4-Stream channel

interface pmd_axis_if #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned USER_W = 1
) (
    input logic clk,
    input logic rst_n
);

  logic              tvalid;
  logic              tready;
  logic [DATA_W-1:0] tdata;
  logic              tlast;
  logic [USER_W-1:0] tuser;

  modport source(output tvalid, output tdata, output tlast, output tuser, input tready);

  modport sink(input tvalid, input tdata, input tlast, input tuser, output tready);

  modport monitor(input tvalid, input tready, input tdata, input tlast, input tuser);

endinterface
