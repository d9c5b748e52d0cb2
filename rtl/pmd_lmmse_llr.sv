// LMMSE LLR unit

module pmd_lmmse_llr
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4
) (
    input logic clk,
    input logic rst_n,
    pmd_vec_if.sink in,
    pmd_grp_param_if.sink param,
    pmd_llr_if.source out
);

  localparam int unsigned LAYER_W = (NT_MAX > 1) ? $clog2(NT_MAX) : 1;
  localparam int unsigned AXES = 2;
  localparam int unsigned STAGES = 10;
  localparam int unsigned LABEL_STAGE = 2;
  localparam int unsigned SCALE_STAGE = 6;
  localparam int unsigned SHIFT_STAGE = 7;
  localparam int unsigned ODD_MULTIPLES = PAM_MAX / 2;
  localparam int unsigned MULTIPLE_W = BETA_W + 3;
  localparam int unsigned LEVEL_FRAC = BETA_FRAC - X_FRAC;
  localparam int unsigned LEVEL_HALF = 1 << (LEVEL_FRAC - 1);
  localparam int unsigned LEVEL_W = X_W;
  localparam int unsigned SCALED_W = MULTIPLE_W + 1;
  localparam int unsigned DIFF_W = X_W + 1;
  localparam int unsigned DIST_W = X_W;
  localparam int unsigned SUM_W = DIST_W + 1;
  localparam int unsigned D_W = 2 * SUM_W;
  localparam int unsigned D_FRAC = 10;
  localparam int unsigned DR_W = D_W - D_FRAC;
  localparam int unsigned PRODUCT_W = DR_W + RECIP_Z_W;
  localparam int unsigned RIGHT_MAX = PRODUCT_W + 1;
  localparam int unsigned LEFT_MAX = LI_W;
  localparam int unsigned ROUNDED_W = PRODUCT_W + 2;
  localparam int unsigned SHIFTED_W = PRODUCT_W + LEFT_MAX;
  localparam int unsigned AMOUNT_W = $clog2(RIGHT_MAX + 1);
  localparam logic signed [SHIFTED_W-1:0] LI_HIGH = SHIFTED_W'((1 << (LI_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] LI_LOW = -LI_HIGH - 1;

  // A level set with no member reads as the largest distance, so that a
  // bit-label table that is not a permutation still gives a bounded LLR.
  localparam logic [DIST_W-1:0] DIST_NONE = '1;

  // Only the low bits of a label nibble and of a bit map nibble are read
  typedef logic [AXIS_BITS_MAX-1:0] axis_label_t;

  typedef struct packed {
    logic       axis;
    logic [1:0] index;
  } map_entry_t;

  // Fields carried to the last stage
  typedef struct packed {
    logic [LAYER_W-1:0]     layer;
    re_tag_t                tag;
    map_entry_t [Q_MAX-1:0] bit_map;
  } slot_t;

  // Everything a broadcast leaves for one context, in one store word
  typedef struct packed {
    map_entry_t [Q_MAX-1:0]               bit_map;
    axis_label_t [PAM_MAX-1:0]            axis_label;
    logic [NT_MAX-1:0][SCALE_SHIFT_W-1:0] shift;
    logic [NT_MAX-1:0][RECIP_Z_W-1:0]     scale;
    logic [NT_MAX-1:0][BETA_W-1:0]        beta;
  } group_word_t;

  // Group parameter store
  group_word_t                     store_write;
  group_word_t                     store_read;

  // Input hold and layer issue
  logic                            accept;
  logic                            issue_busy;
  logic        [      LAYER_W-1:0] issue_layer;
  re_tag_t                         hold_tag;
  logic signed [          X_W-1:0] hold_x        [         AXES] [       NT_MAX];
  logic        [       BETA_W-1:0] issue_beta;
  logic        [   MULTIPLE_W-1:0] issue_multiple[ODD_MULTIPLES];
  slot_t                           issue_slot;

  // Stage valids, slots and the fields that leave the pipeline early
  logic        [       STAGES-1:0] stage_valid;
  slot_t                           stage_slot    [     1:STAGES];
  axis_label_t [      PAM_MAX-1:0] stage_label   [1:LABEL_STAGE];
  logic        [    RECIP_Z_W-1:0] stage_scale   [1:SCALE_STAGE];
  logic signed [SCALE_SHIFT_W-1:0] stage_shift   [1:SHIFT_STAGE];
  logic                            stage_last;

  // Stage results and the logic in front of each stage register
  logic signed [          X_W-1:0] s1_x          [         AXES];
  logic        [   MULTIPLE_W-1:0] s1_multiple   [ODD_MULTIPLES];
  logic signed [     SCALED_W-1:0] level_above   [ODD_MULTIPLES];
  logic signed [     SCALED_W-1:0] level_below   [ODD_MULTIPLES];
  logic signed [      LEVEL_W-1:0] level         [      PAM_MAX];
  logic        [      PAM_MAX-1:0] level_in_use;
  logic signed [          X_W-1:0] s2_x          [         AXES];
  logic signed [      LEVEL_W-1:0] s2_level      [      PAM_MAX];
  logic        [      PAM_MAX-1:0] s2_in_use;
  logic        [       DIST_W-1:0] distance      [         AXES] [      PAM_MAX];
  logic        [      PAM_MAX-1:0] member        [AXIS_BITS_MAX] [            2];
  logic        [       DIST_W-1:0] s3_dist       [         AXES] [      PAM_MAX];
  logic        [      PAM_MAX-1:0] s3_member     [AXIS_BITS_MAX] [            2];
  logic        [       DIST_W-1:0] pair          [         AXES] [AXIS_BITS_MAX] [2] [2];
  logic        [       DIST_W-1:0] s4_pair       [         AXES] [AXIS_BITS_MAX] [2] [2];
  logic        [       DIST_W-1:0] nearest       [         AXES] [AXIS_BITS_MAX] [2];
  logic signed [       DIFF_W-1:0] s5_diff       [         AXES] [AXIS_BITS_MAX];
  logic        [        SUM_W-1:0] s5_sum        [         AXES] [AXIS_BITS_MAX];
  logic signed [          D_W-1:0] s6_d          [         AXES] [AXIS_BITS_MAX];
  logic signed [         DR_W-1:0] s7_dr         [         AXES] [AXIS_BITS_MAX];
  logic        [    RECIP_Z_W-1:0] s7_scale;
  logic signed [    PRODUCT_W-1:0] s8_product    [         AXES] [AXIS_BITS_MAX];
  logic signed [SCALE_SHIFT_W-1:0] s8_shift;
  logic                            shift_left;
  logic        [     AMOUNT_W-1:0] shift_amount;
  logic signed [    ROUNDED_W-1:0] shift_half;
  logic signed [    ROUNDED_W-1:0] s9_rounded    [         AXES] [AXIS_BITS_MAX];
  logic                            s9_left;
  logic        [     AMOUNT_W-1:0] s9_amount;
  logic signed [         LI_W-1:0] saturated     [         AXES] [AXIS_BITS_MAX];
  logic signed [         LI_W-1:0] s10_llr       [         AXES] [AXIS_BITS_MAX];
  logic signed [         LI_W-1:0] symbol_llr    [        Q_MAX];

  // Output collector
  logic                            out_valid;
  re_tag_t                         out_tag;
  logic signed [         LI_W-1:0] out_llr       [       NT_MAX] [        Q_MAX];

  // Store group parameters when the context is ready
  always_comb begin
    for (int b = 0; b < Q_MAX; b++) begin
      store_write.bit_map[b] = param.bit_map[b][$bits(map_entry_t)-1:0];
    end
    for (int m = 0; m < PAM_MAX; m++) begin
      store_write.axis_label[m] = param.axis_label[m][AXIS_BITS_MAX-1:0];
    end
    for (int layer = 0; layer < NT_MAX; layer++) begin
      store_write.shift[layer] = param.scale_shift[layer];
      store_write.scale[layer] = param.scale[layer];
      store_write.beta[layer]  = param.beta[layer];
    end
  end

  // Read the RE's group word as it is accepted. The word holds until the
  // next accept, which comes after the last layer has been issued.
  pmd_ram_1r1w #(
      .DEPTH(CTX),
      .WIDTH($bits(group_word_t))
  ) u_group_store (
      .clk          (clk),
      .write_enable (param.store[PARAM_LMMSE]),
      .write_address(param.ctx),
      .write_data   (store_write),
      .read_enable  (accept),
      .read_address (in.tag.ctx),
      .read_data    (store_read)
  );

  // Take LMMSE REs only
  assign accept = in.valid && !in.tag.kbest;

  always_ff @(posedge clk) begin
    if (accept) begin
      hold_tag <= in.tag;
      for (int layer = 0; layer < NT_MAX; layer++) begin
        hold_x[0][layer] <= in.x_re[layer][X_W-1:0];
        hold_x[1][layer] <= in.x_im[layer][X_W-1:0];
      end
    end
  end

  // Walk the layers, one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_busy  <= 1'b0;
      issue_layer <= '0;
    end else if (accept) begin
      issue_busy  <= 1'b1;
      issue_layer <= '0;
    end else if (issue_busy) begin
      issue_busy  <= 32'(issue_layer) != NT_MAX - 1;
      issue_layer <= issue_layer + 1'b1;
    end
  end

  assign issue_slot.layer   = issue_layer;
  assign issue_slot.tag     = hold_tag;
  assign issue_slot.bit_map = store_read.bit_map;

  // Form the odd multiples of beta
  assign issue_beta         = store_read.beta[issue_layer];

  always_comb begin
    for (int k = 0; k < ODD_MULTIPLES; k++) begin
      issue_multiple[k] = MULTIPLE_W'(issue_beta) * MULTIPLE_W'(2 * k + 1);
    end
  end

  // Advance the stage valids and slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], issue_busy};
    end
  end

  always_ff @(posedge clk) begin
    stage_slot[1] <= issue_slot;
    for (int stage = 2; stage <= STAGES; stage++) begin
      stage_slot[stage] <= stage_slot[stage-1];
    end
  end

  // Carry labels, scale and shift only to the stage that reads them
  always_ff @(posedge clk) begin
    stage_label[1] <= store_read.axis_label;
    for (int stage = 2; stage <= LABEL_STAGE; stage++) begin
      stage_label[stage] <= stage_label[stage-1];
    end
    stage_scale[1] <= store_read.scale[issue_layer];
    for (int stage = 2; stage <= SCALE_STAGE; stage++) begin
      stage_scale[stage] <= stage_scale[stage-1];
    end
    stage_shift[1] <= store_read.shift[issue_layer];
    for (int stage = 2; stage <= SHIFT_STAGE; stage++) begin
      stage_shift[stage] <= stage_shift[stage-1];
    end
  end

  // Fetch the layer's estimate and beta multiples
  always_ff @(posedge clk) begin
    s1_x[0]     <= hold_x[0][issue_layer];
    s1_x[1]     <= hold_x[1][issue_layer];
    s1_multiple <= issue_multiple;
  end

  // Scale the levels by beta, most negative first
  always_comb begin
    int unsigned levels;
    int unsigned half;
    for (int k = 0; k < ODD_MULTIPLES; k++) begin
      level_above[k] = SCALED_W'(s1_multiple[k]) + SCALED_W'(LEVEL_HALF);
      level_below[k] = SCALED_W'(LEVEL_HALF) - SCALED_W'(s1_multiple[k]);
    end
    levels = pam_levels(stage_slot[1].tag.modulation);
    half   = levels >> 1;
    for (int m = 0; m < PAM_MAX; m++) begin
      if (m < half) begin
        level[m] = LEVEL_W'(level_below[half-1-m] >>> LEVEL_FRAC);
      end else if (m < levels) begin
        level[m] = LEVEL_W'(level_above[m-half] >>> LEVEL_FRAC);
      end else begin
        level[m] = '0;
      end
      level_in_use[m] = m < levels;
    end
  end

  always_ff @(posedge clk) begin
    s2_x      <= s1_x;
    s2_level  <= level;
    s2_in_use <= level_in_use;
  end

  // Measure the distance to every level and split the levels by axis bit
  always_comb begin
    logic signed [DIFF_W-1:0] diff;
    axis_label_t label;
    for (int axis = 0; axis < AXES; axis++) begin
      for (int m = 0; m < PAM_MAX; m++) begin
        diff = DIFF_W'(s2_x[axis]) - DIFF_W'(s2_level[m]);
        distance[axis][m] = diff[DIFF_W-1] ? DIST_W'(-diff) : DIST_W'(diff);
      end
    end
    for (int m = 0; m < PAM_MAX; m++) begin
      label = stage_label[LABEL_STAGE][m];
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        member[t][0][m] = s2_in_use[m] && !label[t];
        member[t][1][m] = s2_in_use[m] && label[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_dist   <= distance;
    s3_member <= member;
  end

  // Reduce each level set to two candidates
  always_comb begin
    logic [DIST_W-1:0] masked[  PAM_MAX];
    logic [DIST_W-1:0] quad  [PAM_MAX/2];
    for (int axis = 0; axis < AXES; axis++) begin
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        for (int value = 0; value < 2; value++) begin
          for (int m = 0; m < PAM_MAX; m++) begin
            masked[m] = s3_member[t][value][m] ? s3_dist[axis][m] : DIST_NONE;
          end
          for (int m = 0; m < PAM_MAX / 2; m++) begin
            quad[m] = (masked[2*m+1] < masked[2*m]) ? masked[2*m+1] : masked[2*m];
          end
          for (int m = 0; m < 2; m++) begin
            pair[axis][t][value][m] = (quad[2*m+1] < quad[2*m]) ? quad[2*m+1] : quad[2*m];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    s4_pair <= pair;
  end

  // Pick the nearest level per bit value, then form difference and sum
  always_comb begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        for (int value = 0; value < 2; value++) begin
          nearest[axis][t][value] =
              (s4_pair[axis][t][value][1] < s4_pair[axis][t][value][0]) ?
              s4_pair[axis][t][value][1] : s4_pair[axis][t][value][0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        s5_diff[axis][t] <= $signed(
            DIFF_W'(nearest[axis][t][1])
        ) - $signed(
            DIFF_W'(nearest[axis][t][0])
        );
        s5_sum[axis][t] <= SUM_W'(nearest[axis][t][1]) + SUM_W'(nearest[axis][t][0]);
      end
    end
  end

  // Multiply difference by sum
  always_ff @(posedge clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        s6_d[axis][t] <= D_W'(s5_diff[axis][t]) * $signed(D_W'(s5_sum[axis][t]));
      end
    end
  end

  // Round to Dr and fetch the layer scale
  always_ff @(posedge clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        s7_dr[axis][t] <= DR_W'((s6_d[axis][t] + D_W'(1 << (D_FRAC - 1))) >>> D_FRAC);
      end
    end
    s7_scale <= stage_scale[SCALE_STAGE];
  end

  // Apply the layer scale
  always_ff @(posedge clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        s8_product[axis][t] <= PRODUCT_W'(s7_dr[axis][t]) * PRODUCT_W'($signed({1'b0, s7_scale}));
      end
    end
    s8_shift <= stage_shift[SHIFT_STAGE];
  end

  // Add the rounding bit of a right shift. Shift amounts are clamped
  // where the result no longer changes: a right shift past the product width
  // gives zero, and a left shift by LI_W saturates any non-zero value.
  always_comb begin
    shift_left = s8_shift < 0;
    if (shift_left) begin
      shift_amount = (-32'(s8_shift) > LEFT_MAX) ? AMOUNT_W'(LEFT_MAX) : AMOUNT_W'(-32'(s8_shift));
      shift_half   = '0;
    end else begin
      shift_amount = (32'(s8_shift) > RIGHT_MAX) ? AMOUNT_W'(RIGHT_MAX) : AMOUNT_W'(s8_shift);
      shift_half   = (shift_amount == 0) ? '0 : ROUNDED_W'(1) <<< (shift_amount - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        s9_rounded[axis][t] <= ROUNDED_W'(s8_product[axis][t]) + shift_half;
      end
    end
    s9_left   <= shift_left;
    s9_amount <= shift_amount;
  end

  // Shift and saturate to the internal LLR word
  always_comb begin
    logic signed [SHIFTED_W-1:0] shifted;
    for (int axis = 0; axis < AXES; axis++) begin
      for (int t = 0; t < AXIS_BITS_MAX; t++) begin
        if (s9_left) begin
          shifted = SHIFTED_W'(s9_rounded[axis][t]) <<< s9_amount;
        end else begin
          shifted = SHIFTED_W'(s9_rounded[axis][t]) >>> s9_amount;
        end
        if (shifted > LI_HIGH) begin
          saturated[axis][t] = LI_W'(LI_HIGH);
        end else if (shifted < LI_LOW) begin
          saturated[axis][t] = LI_W'(LI_LOW);
        end else begin
          saturated[axis][t] = LI_W'(shifted);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    s10_llr <= saturated;
  end

  // Map axis bits to symbol bits. Bits beyond the modulation, layers beyond
  // the group and an axis bit index of 3 read as zero.
  always_comb begin
    map_entry_t entry;
    logic [3:0] layers;
    int unsigned bits;
    layers = stage_slot[STAGES].tag.layers;
    bits   = bits_per_symbol(stage_slot[STAGES].tag.modulation);
    for (int b = 0; b < Q_MAX; b++) begin
      entry = stage_slot[STAGES].bit_map[b];
      if (b >= bits || 4'(stage_slot[STAGES].layer) >= layers || entry.index == 2'd3) begin
        symbol_llr[b] = '0;
      end else begin
        symbol_llr[b] = s10_llr[entry.axis][entry.index];
      end
    end
  end

  assign stage_last = 32'(stage_slot[STAGES].layer) == NT_MAX - 1;

  // Collect the layers of one RE
  always_ff @(posedge clk) begin
    if (stage_valid[STAGES-1]) begin
      out_llr[stage_slot[STAGES].layer] <= symbol_llr;
    end
    if (stage_valid[STAGES-1] && stage_last) begin
      out_tag <= stage_slot[STAGES].tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid[STAGES-1] && stage_last;
    end
  end

  // Drive the LLR interface
  assign out.valid = out_valid;
  assign out.tag   = out_tag;

  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      for (int b = 0; b < Q_MAX; b++) begin
        out.llr[layer][b]     = out_llr[layer][b];
        out.missing[layer][b] = 1'b0;
      end
    end
  end

endmodule
