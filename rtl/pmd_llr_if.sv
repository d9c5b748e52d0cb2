// Detector LLRs towards the packer, in sorted layer order

interface pmd_llr_if #(
    parameter int unsigned NT_MAX = 4
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  logic                   valid;
  re_tag_t                tag;
  logic signed [LI_W-1:0] llr    [NT_MAX][Q_MAX];
  logic                   missing[NT_MAX][Q_MAX];

  modport source(output valid, output tag, output llr, output missing);

  modport sink(input valid, input tag, input llr, input missing);

endinterface
