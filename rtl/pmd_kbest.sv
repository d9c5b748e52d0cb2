// K-best list sphere detector

module pmd_kbest
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned RE_INTERVAL = RE_INTERVAL_HS,
    localparam int unsigned LANES = K_FAST_MAX / RE_INTERVAL,
    localparam int unsigned ENGINES = 2 * LANES,
    localparam int unsigned ENGINE_W = $clog2(ENGINES)
) (
    input logic clk,
    input logic rst_n,

    pmd_vec_if.sink          in,
    pmd_grp_param_if.sink    param,
    pmd_grp_info_if.sink     info,
    pmd_kbest_list_if.source out
);

  localparam int unsigned DEPTH = 2 * NT_MAX;
  localparam int unsigned LEVEL_W = $clog2(PAM_MAX);
  localparam int unsigned PIVOT_SQ_W = 2 * KB_R_W - 1;

  // Group settings per context
  logic    [        K_W-1:0]              ctx_k          [    CTX];
  logic    [     NT_MAX-1:0]              ctx_zero       [    CTX];
  logic    [PED_SHIFT_W-1:0]              ctx_ped_shift  [    CTX];

  // Links between levels, index DEPTH being the root and 0 the final list
  logic                                   link_start     [DEPTH+1] [LANES];
  logic                                   link_last      [DEPTH+1] [LANES];
  logic                                   link_valid     [DEPTH+1] [LANES];
  logic    [      PED_W-1:0]              link_ped       [DEPTH+1] [LANES];
  logic    [      DEPTH-1:0][LEVEL_W-1:0] link_path      [DEPTH+1] [LANES];
  logic                                   link_hdr_valid [DEPTH+1];
  re_tag_t                                link_tag       [DEPTH+1];
  logic    [   ENGINE_W-1:0]              link_engine    [DEPTH+1];
  logic                                   link_slow      [DEPTH+1];
  logic    [        K_W-1:0]              link_k         [DEPTH+1];
  logic    [     NT_MAX-1:0]              link_zero      [DEPTH+1];
  logic    [PED_SHIFT_W-1:0]              link_ped_shift [DEPTH+1];
  logic    [        K_W-1:0]              link_parents   [DEPTH+1];
  logic    [      DEPTH-1:0][ KB_Z_W-1:0] link_z         [DEPTH+1];
  logic    [ PIVOT_SQ_W-1:0]              param_pivot_sq [ NT_MAX];
  logic                                   link_next_valid[DEPTH+1];
  logic    [      CTX_W-1:0]              link_next_ctx  [DEPTH+1];

  logic                                   accept;
  logic    [   ENGINE_W-1:0]              engine_count;

  // Keep each context's group settings
  // Permute the zero-layer mask in place when the parameters arrive. Every allocation brings
  // one information broadcast, and a group without the malformed flag then brings one parameter
  // broadcast, so the mask is permuted at most once. A MALFORMED or BUS_ERROR group takes no QRD,
  // so its mask stays zero and unpermuted, and the RE issue skips its REs.
  always_ff @(posedge clk) begin
    if (info.valid) begin
      ctx_k[info.ctx]    <= info.k;
      ctx_zero[info.ctx] <= info.zero_layer;
    end
    if (param.store[PARAM_KBEST]) begin
      ctx_ped_shift[param.ctx] <= param.ped_shift;
      for (int j = 0; j < NT_MAX; j++) begin
        ctx_zero[param.ctx][j] <= ctx_zero[param.ctx][param.perm[j]];
      end
    end
  end

  // Square the pivots of a broadcast for the row stores
  always_comb begin
    for (int j = 0; j < NT_MAX; j++) begin
      param_pivot_sq[j] = PIVOT_SQ_W'(param.kb_r_re[j][j] * param.kb_r_re[j][j]);
    end
  end

  // Start an RE at the root with one parent of PED zero. The n-th K-best RE after reset uses
  // engine n mod ENGINES at every level, and the RE issue keeps the same count for its busy check.
  assign accept = in.valid && in.tag.kbest;
  assign link_next_valid[DEPTH] = accept;
  assign link_next_ctx[DEPTH] = in.tag.ctx;

  always_ff @(posedge clk) begin
    if (accept) begin
      link_tag[DEPTH]       <= in.tag;
      link_engine[DEPTH]    <= engine_count;
      link_slow[DEPTH]      <= ctx_k[in.tag.ctx] > K_W'(K_FAST_MAX);
      link_k[DEPTH]         <= ctx_k[in.tag.ctx];
      link_zero[DEPTH]      <= ctx_zero[in.tag.ctx];
      link_ped_shift[DEPTH] <= ctx_ped_shift[in.tag.ctx];
      for (int j = 0; j < NT_MAX; j++) begin
        link_z[DEPTH][2*j]   <= in.x_re[j];
        link_z[DEPTH][2*j+1] <= in.x_im[j];
      end
    end
    if (!rst_n) begin
      link_hdr_valid[DEPTH] <= 1'b0;
      engine_count          <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        link_start[DEPTH][lane] <= 1'b0;
        link_valid[DEPTH][lane] <= 1'b0;
      end
    end else begin
      link_hdr_valid[DEPTH] <= accept;
      engine_count          <= engine_count + ENGINE_W'(accept);
      for (int lane = 0; lane < LANES; lane++) begin
        link_start[DEPTH][lane] <= accept && (32'(engine_count) & (LANES - 1)) == lane;
        link_valid[DEPTH][lane] <= accept && (32'(engine_count) & (LANES - 1)) == lane;
      end
    end
  end

  // Tie off the root's single parent
  assign link_parents[DEPTH] = K_W'(1);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_root_lane
    assign link_ped[DEPTH][lane]  = '0;
    assign link_path[DEPTH][lane] = '0;
    assign link_last[DEPTH][lane] = 1'b0;
  end

  // Tree row that each level takes, and the row it hands on
  logic signed [    KB_R_W-1:0] level_row_re   [DEPTH] [NT_MAX];
  logic signed [    KB_R_W-1:0] level_row_im   [DEPTH] [NT_MAX];
  logic        [PIVOT_SQ_W-1:0] level_pivot_sq [DEPTH];
  logic signed [    KB_R_W-1:0] handed_row_re  [DEPTH] [NT_MAX];
  logic signed [    KB_R_W-1:0] handed_row_im  [DEPTH] [NT_MAX];
  logic        [PIVOT_SQ_W-1:0] handed_pivot_sq[DEPTH];

  for (genvar coord = 0; coord < DEPTH; coord++) begin : g_level
    localparam int unsigned LAYER = coord / 2;
    localparam int unsigned ENTRIES = NT_MAX - LAYER;
    localparam int unsigned ROW_WORD_W = 2 * ENTRIES * KB_R_W + PIVOT_SQ_W;

    // Keep the row of a layer in the store of its first level, the level of the imaginary part,
    // which hands it on to the level of the real part with the header. Only the entries from the
    // diagonal on are kept, because a level masks every entry left of its own coordinate.
    if (coord % 2 == 1) begin : g_store
      logic [ROW_WORD_W-1:0] write_word;
      logic [ROW_WORD_W-1:0] read_word;

      // Pack the row and its squared pivot
      always_comb begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          write_word[entry*KB_R_W+:KB_R_W] = param.kb_r_re[LAYER][LAYER+entry];
          write_word[(ENTRIES+entry)*KB_R_W+:KB_R_W] = param.kb_r_im[LAYER][LAYER+entry];
        end
        write_word[ROW_WORD_W-1-:PIVOT_SQ_W] = param_pivot_sq[LAYER];
      end

      // Read the row while the header moves down from the level above
      pmd_ram_1r1w #(
          .DEPTH(CTX),
          .WIDTH(ROW_WORD_W)
      ) u_row_store (
          .clk          (clk),
          .write_enable (param.store[PARAM_KBEST]),
          .write_address(param.ctx),
          .write_data   (write_word),
          .read_enable  (link_next_valid[coord+1]),
          .read_address (link_next_ctx[coord+1]),
          .read_data    (read_word)
      );

      // Unpack, with zeros for the entries not kept
      always_comb begin
        for (int k = 0; k < NT_MAX; k++) begin
          level_row_re[coord][k] = '0;
          level_row_im[coord][k] = '0;
        end
        for (int entry = 0; entry < ENTRIES; entry++) begin
          level_row_re[coord][LAYER+entry] = read_word[entry*KB_R_W+:KB_R_W];
          level_row_im[coord][LAYER+entry] = read_word[(ENTRIES+entry)*KB_R_W+:KB_R_W];
        end
        level_pivot_sq[coord] = read_word[ROW_WORD_W-1-:PIVOT_SQ_W];
      end
    end else begin : g_handed
      assign level_row_re[coord]   = handed_row_re[coord+1];
      assign level_row_im[coord]   = handed_row_im[coord+1];
      assign level_pivot_sq[coord] = handed_pivot_sq[coord+1];
    end

    pmd_kbest_level #(
        .NT_MAX(NT_MAX),
        .LANES (LANES),
        .COORD (coord)
    ) u_level (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_start      (link_start[coord+1]),
        .in_valid      (link_valid[coord+1]),
        .in_ped        (link_ped[coord+1]),
        .in_path       (link_path[coord+1]),
        .in_hdr_valid  (link_hdr_valid[coord+1]),
        .in_tag        (link_tag[coord+1]),
        .in_engine     (link_engine[coord+1]),
        .in_slow       (link_slow[coord+1]),
        .in_k          (link_k[coord+1]),
        .in_zero       (link_zero[coord+1]),
        .in_ped_shift  (link_ped_shift[coord+1]),
        .in_parents    (link_parents[coord+1]),
        .in_z          (link_z[coord+1]),
        .row_re        (level_row_re[coord]),
        .row_im        (level_row_im[coord]),
        .pivot_sq      (level_pivot_sq[coord]),
        .out_start     (link_start[coord]),
        .out_last      (link_last[coord]),
        .out_valid     (link_valid[coord]),
        .out_ped       (link_ped[coord]),
        .out_path      (link_path[coord]),
        .out_hdr_valid (link_hdr_valid[coord]),
        .out_tag       (link_tag[coord]),
        .out_engine    (link_engine[coord]),
        .out_slow      (link_slow[coord]),
        .out_k         (link_k[coord]),
        .out_zero      (link_zero[coord]),
        .out_ped_shift (link_ped_shift[coord]),
        .out_parents   (link_parents[coord]),
        .out_z         (link_z[coord]),
        .out_row_re    (handed_row_re[coord]),
        .out_row_im    (handed_row_im[coord]),
        .out_pivot_sq  (handed_pivot_sq[coord]),
        .next_hdr_valid(link_next_valid[coord]),
        .next_ctx      (link_next_ctx[coord])
    );
  end

  // Hand the final list over
  assign out.start          = link_start[0];
  assign out.last           = link_last[0];
  assign out.valid          = link_valid[0];
  assign out.ped            = link_ped[0];
  assign out.path           = link_path[0];
  assign out.hdr_valid      = link_hdr_valid[0];
  assign out.hdr_tag        = link_tag[0];
  assign out.next_hdr_valid = link_next_valid[0];
  assign out.next_ctx       = link_next_ctx[0];

endmodule
