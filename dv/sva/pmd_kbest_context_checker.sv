// K-best context checker

module pmd_kbest_context_checker
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4,
    localparam int unsigned DEPTH = 2 * NT_MAX,
    localparam int unsigned PIVOT_SQ_W = 2 * KB_R_W - 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         info_valid,
    input logic        [     CTX_W-1:0] info_ctx,
    input logic                         param_valid,
    input logic        [     CTX_W-1:0] param_ctx,
    input logic signed [    KB_R_W-1:0] param_r_re [ NT_MAX][NT_MAX],
    input logic signed [    KB_R_W-1:0] param_r_im [ NT_MAX][NT_MAX],
    input logic                         accept,
    input logic        [     CTX_W-1:0] accept_ctx,
    input logic                         hdr_valid  [DEPTH+1],
    input re_tag_t                      tag        [DEPTH+1],
    input logic signed [    KB_R_W-1:0] row_re     [  DEPTH][NT_MAX],
    input logic signed [    KB_R_W-1:0] row_im     [  DEPTH][NT_MAX],
    input logic        [PIVOT_SQ_W-1:0] pivot_sq   [  DEPTH]
);

  localparam int unsigned IN_TREE_W = 8;

  logic        [      CTX-1:0] waiting;
  logic        [IN_TREE_W-1:0] in_tree  [CTX];
  logic signed [   KB_R_W-1:0] shadow_re[CTX] [NT_MAX][NT_MAX];
  logic signed [   KB_R_W-1:0] shadow_im[CTX] [NT_MAX][NT_MAX];

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Track the contexts that wait for their parameters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      if (param_valid) begin
        waiting[param_ctx] <= 1'b0;
      end
      if (info_valid) begin
        waiting[info_ctx] <= 1'b1;
      end
    end
  end

  // Count each context's REs until the last level takes its row
  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < CTX; ctx++) begin
      if (!rst_n) begin
        in_tree[ctx] <= '0;
      end else begin
        in_tree[ctx] <= in_tree[ctx] + IN_TREE_W'(accept && 32'(accept_ctx) == ctx) -
            IN_TREE_W'(hdr_valid[1] && 32'(tag[1].ctx) == ctx);
      end
    end
  end

  // Shadow the rows of every broadcast
  // The stores are written in reset as well, so the shadow is too.
  always_ff @(posedge clk) begin
    if (param_valid) begin
      shadow_re[param_ctx] <= param_r_re;
      shadow_im[param_ctx] <= param_r_im;
    end
  end

  // Take one parameter broadcast per information broadcast
  // The unit permutes the zero-layer mask in place, so a second broadcast would permute it
  // twice.
  params_after_info :
  assert property (param_valid |-> waiting[param_ctx])
  else $error("parameters for context %0d without a new information broadcast", param_ctx);

  // Keep the two broadcasts of a context in separate cycles
  broadcasts_apart :
  assert property (param_valid && info_valid |-> param_ctx != info_ctx)
  else $error("information and parameters of context %0d in one cycle", param_ctx);

  // Take no RE of a context before its parameters, because the mask is permuted on arrival
  re_after_params :
  assert property (accept |-> !waiting[accept_ctx])
  else $error("K-best RE of context %0d before its parameters", accept_ctx);

  // Leave a context's rows alone while any of its REs still needs them
  // The first level of a layer reads the row for both levels, so a write between the two would
  // give them different rows.
  rows_stable :
  assert property (param_valid |-> in_tree[param_ctx] == '0)
  else
    $error(
        "parameters of context %0d written with %0d of its REs in the tree",
        param_ctx,
        in_tree[param_ctx]
    );

  // Give every level the row of its RE's context
  for (genvar coord = 0; coord < DEPTH; coord++) begin : g_level
    localparam int unsigned LAYER = coord / 2;

    logic [CTX_W-1:0] ctx;
    logic             row_matches;

    always_comb begin
      logic signed [KB_R_W-1:0] pivot;
      ctx = tag[coord+1].ctx;
      pivot = shadow_re[ctx][LAYER][LAYER];
      row_matches = 64'(pivot_sq[coord]) == 64'(longint'(pivot) * longint'(pivot));
      for (int column = LAYER; column < NT_MAX; column++) begin
        row_matches &= row_re[coord][column] == shadow_re[ctx][LAYER][column];
        row_matches &= row_im[coord][column] == shadow_im[ctx][LAYER][column];
      end
    end

    row_of_context :
    assert property (hdr_valid[coord+1] |-> row_matches)
    else $error("level %0d took a row that is not the row of context %0d", coord, ctx);
  end

endmodule
