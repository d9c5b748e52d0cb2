// K-best tree level

module pmd_kbest_level
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned LANES = 2,
    parameter int unsigned COORD = 0,
    localparam int unsigned DEPTH = 2 * NT_MAX,
    localparam int unsigned LEVEL_W = $clog2(PAM_MAX),
    localparam int unsigned ENGINES = 2 * LANES,
    localparam int unsigned ENGINE_W = $clog2(ENGINES),
    localparam int unsigned PIVOT_SQ_W = 2 * KB_R_W - 1,
    localparam int unsigned DECIDED = DEPTH - 1 - COORD,
    localparam int unsigned PATH_KEPT = DECIDED > 0 ? DECIDED : 1,
    localparam int unsigned FIRST_KEPT = DEPTH - PATH_KEPT
) (
    input logic clk,
    input logic rst_n,

    // Parents
    input logic                          in_start[LANES],
    input logic                          in_valid[LANES],
    input logic [PED_W-1:0]              in_ped  [LANES],
    input logic [DEPTH-1:0][LEVEL_W-1:0] in_path [LANES],

    // RE header with the first parent
    input logic                                  in_hdr_valid,
    input re_tag_t                               in_tag,
    input logic    [   ENGINE_W-1:0]             in_engine,
    input logic                                  in_slow,
    input logic    [        K_W-1:0]             in_k,
    input logic    [     NT_MAX-1:0]             in_zero,
    input logic    [PED_SHIFT_W-1:0]             in_ped_shift,
    input logic    [        K_W-1:0]             in_parents,
    input logic    [      DEPTH-1:0][KB_Z_W-1:0] in_z,

    // Tree row of this level's layer, read for the RE of in_tag
    input logic signed [    KB_R_W-1:0] row_re  [NT_MAX],
    input logic signed [    KB_R_W-1:0] row_im  [NT_MAX],
    input logic        [PIVOT_SQ_W-1:0] pivot_sq,

    // Survivors
    output logic                          out_start[LANES],
    output logic                          out_last [LANES],
    output logic                          out_valid[LANES],
    output logic [PED_W-1:0]              out_ped  [LANES],
    output logic [DEPTH-1:0][LEVEL_W-1:0] out_path [LANES],

    output logic                                  out_hdr_valid,
    output re_tag_t                               out_tag,
    output logic    [   ENGINE_W-1:0]             out_engine,
    output logic                                  out_slow,
    output logic    [        K_W-1:0]             out_k,
    output logic    [     NT_MAX-1:0]             out_zero,
    output logic    [PED_SHIFT_W-1:0]             out_ped_shift,
    output logic    [        K_W-1:0]             out_parents,
    output logic    [      DEPTH-1:0][KB_Z_W-1:0] out_z,

    // Row handed on with the header, from the level of the imaginary part only
    output logic signed [    KB_R_W-1:0] out_row_re  [NT_MAX],
    output logic signed [    KB_R_W-1:0] out_row_im  [NT_MAX],
    output logic        [PIVOT_SQ_W-1:0] out_pivot_sq,

    // Context of the next header, one cycle ahead of out_hdr_valid
    output logic             next_hdr_valid,
    output logic [CTX_W-1:0] next_ctx
);

  localparam int unsigned CHILD_W = $clog2(PAM_MAX + 1);
  localparam int unsigned ROW_W = KB_R_W + 1;
  localparam int unsigned LATENCY_FAST = KBEST_LEVEL_FAST;
  localparam int unsigned LATENCY_SLOW = KBEST_LEVEL_SLOW;
  localparam int unsigned INTERVAL_FAST = K_FAST_MAX / LANES;
  // Size the header queue for the most REs inside a level. A header stays LATENCY - 1 cycles.
  // Fast REs are one RE interval apart, slow REs two, and a fast RE never follows a slow one
  // inside the tree, so a mix holds no more than the fast class alone.
  localparam int unsigned HDR_DEPTH_FAST = (LATENCY_FAST - 1 + INTERVAL_FAST - 1) / INTERVAL_FAST;
  localparam int unsigned HDR_DEPTH_SLOW = (LATENCY_SLOW - 1 + 2 * INTERVAL_FAST - 1) /
      (2 * INTERVAL_FAST);
  localparam int unsigned HDR_DEPTH = HDR_DEPTH_FAST > HDR_DEPTH_SLOW ? HDR_DEPTH_FAST :
      HDR_DEPTH_SLOW;
  // Keep one index bit at depth one, where $clog2 gives zero
  localparam int unsigned HDR_W = HDR_DEPTH > 1 ? $clog2(HDR_DEPTH) : 1;

  typedef struct packed {
    re_tag_t tag;
    logic    slow;
  } header_t;

  // RE settings of this level
  logic                                     active;
  logic                                     hold;
  logic        [  CHILD_W-1:0]              children;
  logic        [          7:0]              expanded;
  logic                                     skip;
  logic        [      K_W-1:0]              survivors;
  logic signed [   KB_R_W-1:0]              pivot;

  // Expanded parents per lane
  logic                                     exp_start      [    LANES];
  logic                                     exp_valid      [    LANES];
  logic        [ ENGINE_W-1:0]              exp_engine     [    LANES];
  logic                                     exp_slow       [    LANES];
  logic        [  CHILD_W-1:0]              exp_children   [    LANES];
  logic                                     exp_skip       [    LANES];
  logic        [      K_W-1:0]              exp_survivors  [    LANES];
  logic        [PATH_KEPT-1:0][LEVEL_W-1:0] exp_path       [    LANES];
  logic        [    PED_W-1:0]              exp_child_ped  [    LANES] [PAM_MAX];
  logic        [  LEVEL_W-1:0]              exp_child_level[    LANES] [PAM_MAX];

  // Engine outputs and state
  logic                                     engine_active  [  ENGINES];
  logic                                     engine_start   [  ENGINES];
  logic                                     engine_last    [  ENGINES];
  logic                                     engine_valid   [  ENGINES];
  logic        [    PED_W-1:0]              engine_ped     [  ENGINES];
  logic        [    DEPTH-1:0][LEVEL_W-1:0] engine_path    [  ENGINES];
  logic        [  ENGINES-1:0]              engine_first;

  // Header queue, in RE order
  header_t                                  queue          [HDR_DEPTH];
  logic        [    HDR_W-1:0]              write_index;
  logic        [    HDR_W-1:0]              read_index;
  logic        [      HDR_W:0]              queue_count;
  logic                                     pop;

  // Derive the level's settings from the header
  always_comb begin
    int unsigned levels;
    levels = pam_levels(in_tag.modulation);
    active = 32'(COORD) < 2 * 32'(in_tag.layers);
    hold   = !active || in_zero[COORD/2];
    if (hold) begin
      children = CHILD_W'(1);
    end else if (32'(in_k) < levels) begin
      children = CHILD_W'(in_k);
    end else begin
      children = CHILD_W'(levels);
    end
    expanded  = 8'(in_parents) * 8'(children);
    skip      = hold || expanded <= 8'(in_k);
    survivors = skip ? K_W'(expanded) : in_k;
  end

  // Build the real row of R over the decided levels
  logic signed [ROW_W-1:0] row[FIRST_KEPT:DEPTH-1];

  always_comb begin
    for (int d = FIRST_KEPT; d < DEPTH; d++) begin
      logic signed [ROW_W-1:0] real_part;
      logic signed [ROW_W-1:0] imag_part;
      real_part = ROW_W'(row_re[d/2]);
      imag_part = ROW_W'(row_im[d/2]);
      if (d <= COORD || 32'(d) >= 2 * 32'(in_tag.layers)) begin
        row[d] = '0;
      end else if (COORD % 2 == 0) begin
        row[d] = (d % 2 == 0) ? real_part : -imag_part;
      end else begin
        row[d] = (d % 2 == 0) ? imag_part : real_part;
      end
    end
    pivot = row_re[COORD/2];
  end

  // Expand only the decided coordinates of each parent path. The coordinates from this level
  // down are still zero.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pmd_kbest_expand #(
        .NT_MAX  (NT_MAX),
        .COORD   (COORD),
        .ENGINE_W(ENGINE_W)
    ) u_expand (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_start       (in_start[lane]),
        .in_valid       (in_valid[lane]),
        .in_ped         (in_ped[lane]),
        .in_path        (in_path[lane][DEPTH-1-:PATH_KEPT]),
        .re_engine      (in_engine),
        .re_slow        (in_slow),
        .re_hold        (hold),
        .re_bypass      (!active),
        .re_children    (children),
        .re_skip        (skip),
        .re_survivors   (survivors),
        .re_modulation  (in_tag.modulation),
        .re_ped_shift   (in_ped_shift),
        .re_z           (in_z[COORD]),
        .re_row         (row),
        .re_pivot       (pivot),
        .re_pivot_sq    (pivot_sq),
        .out_start      (exp_start[lane]),
        .out_valid      (exp_valid[lane]),
        .out_engine     (exp_engine[lane]),
        .out_slow       (exp_slow[lane]),
        .out_children   (exp_children[lane]),
        .out_skip       (exp_skip[lane]),
        .out_survivors  (exp_survivors[lane]),
        .out_path       (exp_path[lane]),
        .out_child_ped  (exp_child_ped[lane]),
        .out_child_level(exp_child_level[lane])
    );
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    localparam int unsigned LANE = engine % LANES;

    pmd_kbest_sorter #(
        .NT_MAX  (NT_MAX),
        .COORD   (COORD),
        .ENGINE  (engine),
        .ENGINE_W(ENGINE_W)
    ) u_sorter (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_start      (exp_start[LANE]),
        .in_valid      (exp_valid[LANE]),
        .in_engine     (exp_engine[LANE]),
        .in_slow       (exp_slow[LANE]),
        .in_children   (exp_children[LANE]),
        .in_skip       (exp_skip[LANE]),
        .in_survivors  (exp_survivors[LANE]),
        .in_path       (exp_path[LANE]),
        .in_child_ped  (exp_child_ped[LANE]),
        .in_child_level(exp_child_level[LANE]),
        .out_active    (engine_active[engine]),
        .out_start     (engine_start[engine]),
        .out_last      (engine_last[engine]),
        .out_valid     (engine_valid[engine]),
        .out_ped       (engine_ped[engine]),
        .out_path      (engine_path[engine]),
        .pop_first     (engine_first[engine])
    );
  end

  // Select the popping engine of each lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_start[lane] = 1'b0;
      out_last[lane]  = 1'b0;
      out_valid[lane] = 1'b0;
      out_ped[lane]   = engine_ped[lane];
      out_path[lane]  = engine_path[lane];
      for (int engine = lane; engine < ENGINES; engine += LANES) begin
        if (engine_active[engine]) begin
          out_start[lane] = engine_start[engine];
          out_last[lane]  = engine_last[engine];
          out_valid[lane] = engine_valid[engine];
          out_ped[lane]   = engine_ped[engine];
          out_path[lane]  = engine_path[engine];
        end
      end
    end
  end

  // Queue headers from input to first survivor
  assign pop = |engine_first;

  always_ff @(posedge clk) begin
    if (in_hdr_valid) begin
      queue[write_index] <= '{tag: in_tag, slow: in_slow};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      queue_count <= '0;
    end else begin
      if (in_hdr_valid) begin
        write_index <= (write_index == HDR_W'(HDR_DEPTH - 1)) ? '0 : write_index + 1'b1;
      end
      if (pop) begin
        read_index <= (read_index == HDR_W'(HDR_DEPTH - 1)) ? '0 : read_index + 1'b1;
      end
      queue_count <= queue_count + (HDR_W + 1)'(in_hdr_valid) - (HDR_W + 1)'(pop);
    end
  end

  assign next_hdr_valid = pop;
  assign next_ctx       = queue[read_index].tag.ctx;

  always_ff @(posedge clk) begin
    if (pop) begin
      out_tag  <= queue[read_index].tag;
      out_slow <= queue[read_index].slow;
    end
    if (!rst_n) begin
      out_hdr_valid <= 1'b0;
    end else begin
      out_hdr_valid <= pop;
    end
  end

  // Queue the row for the level of the real part of this layer
  // That level keeps no store of its own. It captures the row with its first parent, one cycle
  // after the pop, which is when a read of a store on the pop would have returned it.
  if (COORD % 2 == 1) begin : g_hand_on
    localparam int unsigned LAYER = COORD / 2;
    localparam int unsigned ENTRIES = NT_MAX - LAYER;

    typedef struct packed {
      logic [ENTRIES-1:0][KB_R_W-1:0] re;
      logic [ENTRIES-1:0][KB_R_W-1:0] im;
      logic [PIVOT_SQ_W-1:0]          pivot_sq;
    } row_t;

    row_t row_in;
    row_t row_queue[HDR_DEPTH];
    row_t row_held;

    always_comb begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        row_in.re[entry] = row_re[LAYER+entry];
        row_in.im[entry] = row_im[LAYER+entry];
      end
      row_in.pivot_sq = pivot_sq;
    end

    always_ff @(posedge clk) begin
      if (in_hdr_valid) begin
        row_queue[write_index] <= row_in;
      end
      if (pop) begin
        row_held <= row_queue[read_index];
      end
    end

    // Unpack, with zeros left of the diagonal
    always_comb begin
      for (int k = 0; k < NT_MAX; k++) begin
        out_row_re[k] = '0;
        out_row_im[k] = '0;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        out_row_re[LAYER+entry] = row_held.re[entry];
        out_row_im[LAYER+entry] = row_held.im[entry];
      end
      out_pivot_sq = row_held.pivot_sq;
    end
  end else begin : g_no_hand_on
    always_comb begin
      for (int k = 0; k < NT_MAX; k++) begin
        out_row_re[k] = '0;
        out_row_im[k] = '0;
      end
      out_pivot_sq = '0;
    end
  end

  // Queue the search settings for the levels below, with only their received values and
  // zero-layer flags, because this level takes its own from the input and the levels above are
  // done. The last level hands on only the tag and the class.
  if (COORD > 0) begin : g_below
    localparam int unsigned ZERO_KEPT = (COORD + 1) / 2;

    typedef struct packed {
      logic [ENGINE_W-1:0]          engine;
      logic [K_W-1:0]               k;
      logic [ZERO_KEPT-1:0]         zero;
      logic [PED_SHIFT_W-1:0]       ped_shift;
      logic [K_W-1:0]               parents;
      logic [COORD-1:0][KB_Z_W-1:0] z;
    } search_t;

    search_t                             search_queue[HDR_DEPTH];
    logic    [ZERO_KEPT-1:0]             zero_held;
    logic    [    COORD-1:0][KB_Z_W-1:0] z_held;

    always_ff @(posedge clk) begin
      if (in_hdr_valid) begin
        search_queue[write_index] <= '{
            engine: in_engine,
            k: in_k,
            zero: in_zero[ZERO_KEPT-1:0],
            ped_shift: in_ped_shift,
            parents: survivors,
            z: in_z[COORD-1:0]
        };
      end
      if (pop) begin
        out_engine    <= search_queue[read_index].engine;
        out_k         <= search_queue[read_index].k;
        zero_held     <= search_queue[read_index].zero;
        out_ped_shift <= search_queue[read_index].ped_shift;
        out_parents   <= search_queue[read_index].parents;
        z_held        <= search_queue[read_index].z;
      end
    end

    assign out_zero = NT_MAX'(zero_held);
    assign out_z    = (DEPTH * KB_Z_W)'(z_held);
  end else begin : g_last
    assign out_engine    = '0;
    assign out_k         = '0;
    assign out_zero      = '0;
    assign out_ped_shift = '0;
    assign out_parents   = '0;
    assign out_z         = '0;
  end

endmodule
