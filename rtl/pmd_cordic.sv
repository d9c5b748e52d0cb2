// CORDIC lane, vectoring and rotation

module pmd_cordic
  import pmd_pkg::*;
#(
    parameter int unsigned VECTORS = 2,
    parameter int unsigned TAG_W = 1,
    localparam int unsigned VECTOR_W = (VECTORS > 1) ? $clog2(VECTORS) : 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic                        in_vectoring,
    input  logic        [ VECTOR_W-1:0] in_slot,
    input  logic signed [QR_WORK_W-1:0] in_x,
    input  logic signed [QR_WORK_W-1:0] in_y,
    input  logic        [    TAG_W-1:0] in_tag,
    output logic                        out_valid,
    output logic        [ VECTOR_W-1:0] out_slot,
    output logic signed [QR_WORK_W-1:0] out_x,
    output logic signed [QR_WORK_W-1:0] out_y,
    output logic        [    TAG_W-1:0] out_tag
);

  localparam int unsigned GAIN_SHIFT = CORDIC_GAIN_FRAC + CORDIC_GUARD;
  localparam int unsigned PRODUCT_W = CORDIC_W + CORDIC_GAIN_FRAC + 1;
  localparam logic signed [CORDIC_GAIN_FRAC:0] GAIN = CORDIC_GAIN_INV;

  logic                        stage_valid       [CORDIC_ITER+1];
  logic                        stage_vectoring   [CORDIC_ITER+1];
  logic        [ VECTOR_W-1:0] stage_slot        [CORDIC_ITER+1];
  logic        [    TAG_W-1:0] stage_tag         [CORDIC_ITER+1];
  logic signed [ CORDIC_W-1:0] stage_x           [CORDIC_ITER+1];
  logic signed [ CORDIC_W-1:0] stage_y           [CORDIC_ITER+1];

  logic                        held_flip         [      VECTORS];
  logic                        flip;
  logic signed [ CORDIC_W-1:0] entry_x;
  logic signed [ CORDIC_W-1:0] entry_y;

  logic                        product_valid;
  logic                        product_vectoring;
  logic        [ VECTOR_W-1:0] product_slot;
  logic        [    TAG_W-1:0] product_tag;
  logic signed [PRODUCT_W-1:0] product_x;
  logic signed [PRODUCT_W-1:0] product_y;

  function automatic logic signed [CORDIC_W-1:0] add_or_subtract(
      logic signed [CORDIC_W-1:0] base, logic signed [CORDIC_W-1:0] operand, logic subtract);
    return base + (operand ^ {CORDIC_W{subtract}}) + CORDIC_W'(subtract);
  endfunction

  function automatic logic signed [QR_WORK_W-1:0] compensate(logic signed [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (product + (PRODUCT_W'(1) <<< (GAIN_SHIFT - 1))) >>> GAIN_SHIFT;
    if (rounded > PRODUCT_W'((1 << (QR_WORK_W - 1)) - 1)) begin
      return QR_WORK_W'((1 << (QR_WORK_W - 1)) - 1);
    end else if (rounded < -PRODUCT_W'(1 << (QR_WORK_W - 1))) begin
      return QR_WORK_W'(-(1 << (QR_WORK_W - 1)));
    end
    return QR_WORK_W'(rounded);
  endfunction

  // Widen and flip into the right half plane
  assign flip = in_vectoring ? in_x[QR_WORK_W-1] : held_flip[in_slot];
  assign entry_x = CORDIC_W'(in_x) <<< CORDIC_GUARD;
  assign entry_y = CORDIC_W'(in_y) <<< CORDIC_GUARD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= in_valid;
    end
    stage_vectoring[0] <= in_vectoring;
    stage_slot[0]      <= in_slot;
    stage_tag[0]       <= in_tag;
    stage_x[0]         <= flip ? -entry_x : entry_x;
    stage_y[0]         <= flip ? -entry_y : entry_y;
    if (in_valid && in_vectoring) begin
      held_flip[in_slot] <= flip;
    end
  end

  // Micro-rotations, one per stage
  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_iteration
    logic held_up[VECTORS];
    logic up;

    // Vectoring takes the sign of its own y, rotation the sign its vector left here
    assign up = stage_vectoring[i] ? !stage_y[i][CORDIC_W-1] : held_up[stage_slot[i]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[i+1] <= 1'b0;
      end else begin
        stage_valid[i+1] <= stage_valid[i];
      end
      stage_vectoring[i+1] <= stage_vectoring[i];
      stage_slot[i+1]      <= stage_slot[i];
      stage_tag[i+1]       <= stage_tag[i];
      stage_x[i+1]         <= add_or_subtract(stage_x[i], stage_y[i] >>> i, !up);
      stage_y[i+1]         <= add_or_subtract(stage_y[i], stage_x[i] >>> i, up);
      if (stage_valid[i] && stage_vectoring[i]) begin
        held_up[stage_slot[i]] <= up;
      end
    end
  end

  // Multiply by the inverse gain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= stage_valid[CORDIC_ITER];
    end
    product_vectoring <= stage_vectoring[CORDIC_ITER];
    product_slot      <= stage_slot[CORDIC_ITER];
    product_tag       <= stage_tag[CORDIC_ITER];
    product_x         <= PRODUCT_W'(stage_x[CORDIC_ITER]) * PRODUCT_W'(GAIN);
    product_y         <= PRODUCT_W'(stage_y[CORDIC_ITER]) * PRODUCT_W'(GAIN);
  end

  // Round and saturate, dropping y of a vectoring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= product_valid;
    end
    out_slot <= product_slot;
    out_tag  <= product_tag;
    out_x    <= compensate(product_x);
    out_y    <= product_vectoring ? '0 : compensate(product_y);
  end

endmodule
