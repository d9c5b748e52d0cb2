// RE issue to matrix-vector engine

interface pmd_re_if #(
    parameter int unsigned NR  = 4,
    parameter int unsigned Y_W = 21
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  logic                  valid;
  re_tag_t               tag;
  logic signed [Y_W-1:0] y_re  [NR];
  logic signed [Y_W-1:0] y_im  [NR];

  modport source(output valid, output tag, output y_re, output y_im);

  modport sink(input valid, input tag, input y_re, input y_im);

endinterface
