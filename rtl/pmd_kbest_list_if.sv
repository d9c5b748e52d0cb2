// K-best final list towards the list LLR unit

interface pmd_kbest_list_if #(
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned LANES  = 2
) (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  localparam int unsigned DEPTH = 2 * NT_MAX;
  localparam int unsigned LEVEL_W = $clog2(PAM_MAX);

  // One candidate slot per lane and cycle
  logic                             start          [LANES];
  logic                             last           [LANES];
  logic                             valid          [LANES];
  logic    [PED_W-1:0]              ped            [LANES];
  logic    [DEPTH-1:0][LEVEL_W-1:0] path           [LANES];

  // RE header, in the cycle of its first slot
  logic                             hdr_valid;
  re_tag_t                          hdr_tag;

  // Context of the next header, one cycle ahead of hdr_valid
  logic                             next_hdr_valid;
  logic    [CTX_W-1:0]              next_ctx;

  modport source(
      output start,
      output last,
      output valid,
      output ped,
      output path,
      output hdr_valid,
      output hdr_tag,
      output next_hdr_valid,
      output next_ctx
  );

  modport sink(
      input start,
      input last,
      input valid,
      input ped,
      input path,
      input hdr_valid,
      input hdr_tag,
      input next_hdr_valid,
      input next_ctx
  );

endinterface
