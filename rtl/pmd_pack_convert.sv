// Packer LLR conversion

module pmd_pack_convert
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX   = 4,
    localparam int unsigned LAYER_W  = (NT_MAX > 1) ? $clog2(NT_MAX) : 1,
    localparam int unsigned RE_BYTES = NT_MAX * Q_MAX,
    localparam int unsigned RE_SAT_W = $clog2(RE_BYTES + 1)
) (
    input logic clk,
    input logic rst_n,

    pmd_llr_if.sink source,

    // Group of the RE being converted
    output logic [  CTX_W-1:0] lookup_ctx,
    input  logic [ GAIN_W-1:0] gain,
    input  logic [ CLIP_W-1:0] clip,
    input  logic [ NT_MAX-1:0] zero_layer,
    input  logic [LAYER_W-1:0] perm      [NT_MAX],

    // Finished RE towards the reorder buffer
    output logic                      write_valid,
    input  logic                      write_grant,
    output logic [         ROB_W-1:0] write_seq,
    output logic [RE_BYTES*LLR_W-1:0] write_bytes,
    output logic [      RE_SAT_W-1:0] write_sat,
    output logic [               4:0] write_y_overflow
);

  localparam int unsigned PRODUCT_W = LI_W + GAIN_W;
  localparam int unsigned GAIN_SHIFT = GAIN_FRAC + LI_FRAC;
  localparam int unsigned SCALED_W = PRODUCT_W - GAIN_SHIFT + 1;
  localparam int unsigned BASE_W = $clog2(RE_BYTES + 1);
  localparam int unsigned LANE_SAT_W = $clog2(Q_MAX + 1);

  typedef struct packed {
    logic              first;
    logic              last;
    logic              active;
    logic              zero;
    logic [BASE_W-1:0] base;
    logic [2:0]        bits;
    logic [CLIP_W-1:0] clip;
    logic [ROB_W-1:0]  seq;
    logic [4:0]        y_overflow;
  } slot_t;

  // Input hold and layer walk
  logic                             issue_busy;
  logic        [       LAYER_W-1:0] issue_layer;
  logic        [         CTX_W-1:0] hold_ctx;
  logic        [         ROB_W-1:0] hold_seq;
  logic        [               4:0] hold_y_overflow;
  logic        [               3:0] hold_layers;
  mod_e                             hold_modulation;
  logic        [               2:0] bits;
  logic signed [          LI_W-1:0] hold_llr         [NT_MAX] [Q_MAX];
  logic                             hold_missing     [NT_MAX] [Q_MAX];
  logic        [       LAYER_W-1:0] issue_original;
  slot_t                            issue_slot;

  // Pipeline stages
  logic        [               3:1] stage_valid;
  slot_t                            stage_slot       [   1:3];
  logic signed [          LI_W-1:0] s1_llr           [ Q_MAX];
  logic        [         Q_MAX-1:0] s1_missing;
  logic        [        GAIN_W-1:0] s1_gain;
  logic signed [     PRODUCT_W-1:0] s2_product       [ Q_MAX];
  logic        [         Q_MAX-1:0] s2_missing;
  logic        [         Q_MAX-1:0] s2_positive;
  logic signed [      SCALED_W-1:0] s3_scaled        [ Q_MAX];
  logic        [         Q_MAX-1:0] s3_missing;
  logic        [         Q_MAX-1:0] s3_positive;

  // Layer result and RE collector
  logic        [         LLR_W-1:0] lane_byte        [ Q_MAX];
  logic        [         Q_MAX-1:0] lane_saturated;
  logic        [    LANE_SAT_W-1:0] layer_sat;
  logic        [RE_BYTES*LLR_W-1:0] collect_next;
  logic        [RE_BYTES*LLR_W-1:0] collect_bytes;
  logic        [      RE_SAT_W-1:0] collect_sat;
  logic        [      RE_SAT_W-1:0] collect_sat_next;

  // Hold the RE for the layer walk
  always_ff @(posedge clk) begin
    if (source.valid) begin
      hold_ctx        <= source.tag.ctx;
      hold_seq        <= source.tag.seq;
      hold_y_overflow <= source.tag.y_overflow;
      hold_layers     <= source.tag.layers;
      hold_modulation <= source.tag.modulation;
      hold_llr        <= source.llr;
      hold_missing    <= source.missing;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_busy  <= 1'b0;
      issue_layer <= '0;
    end else if (source.valid) begin
      issue_busy  <= 1'b1;
      issue_layer <= '0;
    end else if (issue_busy) begin
      issue_busy  <= 32'(issue_layer) != NT_MAX - 1;
      issue_layer <= issue_layer + 1'b1;
    end
  end

  // Look up the layer's place in the group
  assign lookup_ctx            = hold_ctx;
  assign bits                  = 3'(bits_per_symbol(hold_modulation));
  assign issue_original        = perm[issue_layer];
  assign issue_slot.first      = issue_layer == '0;
  assign issue_slot.last       = 32'(issue_layer) == NT_MAX - 1;
  assign issue_slot.active     = 4'(issue_layer) < hold_layers;
  assign issue_slot.zero       = zero_layer[issue_original];
  assign issue_slot.base       = BASE_W'(issue_original) * BASE_W'(bits);
  assign issue_slot.bits       = bits;
  assign issue_slot.clip       = clip;
  assign issue_slot.seq        = hold_seq;
  assign issue_slot.y_overflow = hold_y_overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[2:1], issue_busy};
    end
  end

  always_ff @(posedge clk) begin
    stage_slot[1] <= issue_slot;
    stage_slot[2] <= stage_slot[1];
    stage_slot[3] <= stage_slot[2];
  end

  // Fetch the layer's LLRs
  always_ff @(posedge clk) begin
    for (int b = 0; b < Q_MAX; b++) begin
      s1_llr[b]     <= hold_llr[issue_layer][b];
      s1_missing[b] <= hold_missing[issue_layer][b];
    end
    s1_gain <= gain;
  end

  // Apply the output gain
  always_ff @(posedge clk) begin
    for (int b = 0; b < Q_MAX; b++) begin
      s2_product[b]  <= PRODUCT_W'(s1_llr[b]) * PRODUCT_W'($signed({1'b0, s1_gain}));
      s2_positive[b] <= s1_llr[b] > 0;
    end
    s2_missing <= s1_missing;
  end

  // Round off the gain and LLR fractions
  always_ff @(posedge clk) begin
    for (int b = 0; b < Q_MAX; b++) begin
      s3_scaled[b] <= SCALED_W'((s2_product[b] + PRODUCT_W'(1 << (GAIN_SHIFT - 1))) >>> GAIN_SHIFT);
    end
    s3_missing  <= s2_missing;
    s3_positive <= s2_positive;
  end

  // Clamp, then force missing and zero layers
  always_comb begin
    logic signed [SCALED_W-1:0] limit;
    limit = SCALED_W'($signed({1'b0, stage_slot[3].clip}));
    layer_sat = '0;
    for (int b = 0; b < Q_MAX; b++) begin
      lane_saturated[b] = 1'b0;
      if (stage_slot[3].zero) begin
        lane_byte[b] = '0;
      end else if (s3_missing[b]) begin
        lane_byte[b] = s3_positive[b] ? LLR_W'(limit) : LLR_W'(-limit);
      end else if (s3_scaled[b] > limit) begin
        lane_byte[b]      = LLR_W'(limit);
        lane_saturated[b] = 1'b1;
      end else if (s3_scaled[b] < -limit) begin
        lane_byte[b]      = LLR_W'(-limit);
        lane_saturated[b] = 1'b1;
      end else begin
        lane_byte[b] = LLR_W'(s3_scaled[b]);
      end
      if (stage_slot[3].active && 3'(b) < stage_slot[3].bits) begin
        layer_sat = layer_sat + LANE_SAT_W'(lane_saturated[b]);
      end
    end
  end

  // Place the layer at its original position, RE-major then bit
  always_comb begin
    logic [BASE_W-1:0] offset;
    collect_next = collect_bytes;
    for (int position = 0; position < RE_BYTES; position++) begin
      offset = BASE_W'(position) - stage_slot[3].base;
      if (stage_slot[3].active && BASE_W'(position) >= stage_slot[3].base &&
          offset < BASE_W'(stage_slot[3].bits)) begin
        collect_next[position*LLR_W+:LLR_W] = lane_byte[offset[$clog2(Q_MAX)-1:0]];
      end
    end
    collect_sat_next = (stage_slot[3].first ? '0 : collect_sat) + RE_SAT_W'(layer_sat);
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      collect_bytes <= collect_next;
      collect_sat   <= collect_sat_next;
    end
    if (stage_valid[3] && stage_slot[3].last) begin
      write_bytes      <= collect_next;
      write_sat        <= collect_sat_next;
      write_seq        <= stage_slot[3].seq;
      write_y_overflow <= stage_slot[3].y_overflow;
    end
  end

  // Hold the finished RE until the reorder buffer takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else if (stage_valid[3] && stage_slot[3].last) begin
      write_valid <= 1'b1;
    end else if (write_grant) begin
      write_valid <= 1'b0;
    end
  end

endmodule
