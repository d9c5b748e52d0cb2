// Minimum-norm pivot search

module pmd_qrd_pivot
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX  = 4,
    parameter  int unsigned TAG_W   = 1,
    localparam int unsigned LAYER_W = $clog2(NT_MAX),
    localparam int unsigned LEVELS  = $clog2(NT_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input logic [NORM_W-1:0] in_norm    [NT_MAX],
    input logic [NT_MAX-1:0] in_eligible,
    input logic [ TAG_W-1:0] in_tag,

    output logic               out_valid,
    output logic [LAYER_W-1:0] out_index,
    output logic [  TAG_W-1:0] out_tag
);

  typedef struct packed {
    logic               eligible;
    logic [NORM_W-1:0]  norm;
    logic [LAYER_W-1:0] index;
  } candidate_t;

  candidate_t             entry      [  NT_MAX];
  candidate_t             candidate  [1:LEVELS] [NT_MAX/2];
  logic                   level_valid[1:LEVELS];
  logic       [TAG_W-1:0] level_tag  [1:LEVELS];

  // The left candidate wins a tie, so the lower layer is taken
  function automatic candidate_t pick(candidate_t left, candidate_t right);
    if (right.eligible && (!left.eligible || right.norm < left.norm)) begin
      return right;
    end
    return left;
  endfunction

  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      entry[layer] = '{
          eligible: in_eligible[layer],
          norm: in_norm[layer],
          index: LAYER_W'(layer)
      };
    end
  end

  // Halve the candidates per stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int level = 1; level <= LEVELS; level++) begin
        level_valid[level] <= 1'b0;
      end
    end else begin
      level_valid[1] <= in_valid;
      for (int level = 2; level <= LEVELS; level++) begin
        level_valid[level] <= level_valid[level-1];
      end
    end
    level_tag[1] <= in_tag;
    for (int pair = 0; pair < NT_MAX / 2; pair++) begin
      candidate[1][pair] <= pick(entry[2*pair], entry[2*pair+1]);
    end
    for (int level = 2; level <= LEVELS; level++) begin
      level_tag[level] <= level_tag[level-1];
      for (int pair = 0; pair < (NT_MAX >> level); pair++) begin
        candidate[level][pair] <= pick(candidate[level-1][2*pair], candidate[level-1][2*pair+1]);
      end
    end
  end

  assign out_valid = level_valid[LEVELS];
  assign out_index = candidate[LEVELS][0].index;
  assign out_tag   = level_tag[LEVELS];

endmodule
