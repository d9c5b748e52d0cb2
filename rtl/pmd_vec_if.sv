// Matrix-vector engine result towards a detector

interface pmd_vec_if #(
    parameter int unsigned NT_MAX = 4
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  logic                     valid;
  re_tag_t                  tag;
  logic signed [KB_Z_W-1:0] x_re  [NT_MAX];
  logic signed [KB_Z_W-1:0] x_im  [NT_MAX];

  modport source(output valid, output tag, output x_re, output x_im);

  modport sink(input valid, input tag, input x_re, input x_im);

endinterface
