// Newton-Raphson reciprocal

module pmd_recip
  import pmd_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic [ RECIP_IN_W-1:0] in_value,
    input  logic [      TAG_W-1:0] in_tag,
    output logic                   out_valid,
    output logic [  RECIP_Z_W-1:0] out_z,
    output logic [RECIP_POS_W-1:0] out_position,
    output logic                   out_saturated,
    output logic [      TAG_W-1:0] out_tag
);

  // Detect, normalize, then four stages per iteration
  localparam int unsigned ITER_STAGES = 4;
  localparam int unsigned STAGES = 2 + ITER_STAGES * RECIP_ITER;
  localparam int unsigned PRODUCT_W = RECIP_M_W + RECIP_Z_W;
  localparam int unsigned DELTA_W = RECIP_Z_W + 1;
  localparam int unsigned UPDATE_W = RECIP_Z_W + DELTA_W;
  localparam logic [RECIP_Z_W-1:0] Z_SATURATED = '1;
  localparam logic [DELTA_W-1:0] TWO = DELTA_W'(1) << (RECIP_Z_FRAC + 1);
  localparam logic [UPDATE_W-1:0] HALF = UPDATE_W'(1) << (RECIP_Z_FRAC - 1);

  logic [STAGES-1:0] valid;
  logic [TAG_W-1:0] tag[STAGES];
  logic [RECIP_POS_W-1:0] position[STAGES];
  logic saturated[STAGES];
  logic [RECIP_M_W-1:0] mantissa[1:STAGES-1];
  logic [RECIP_Z_W-1:0] z[1:STAGES-1];
  logic [PRODUCT_W-1:0] product[RECIP_ITER];
  logic [DELTA_W-1:0] delta[RECIP_ITER];
  logic [UPDATE_W-1:0] update[RECIP_ITER];
  logic [RECIP_IN_W-1:0] value;
  logic [RECIP_POS_W-1:0] leading_one;
  logic [RECIP_M_W-1:0] normalized;

  // Find the leading one
  always_comb begin
    leading_one = '0;
    for (int bit_index = 0; bit_index < RECIP_IN_W; bit_index++) begin
      if (in_value[bit_index]) begin
        leading_one = RECIP_POS_W'(bit_index);
      end
    end
  end

  // Shift the leading one to the top
  assign normalized = RECIP_M_W'((value << (RECIP_IN_W - 1 - 32'(position[0]))) >>
                                 (RECIP_IN_W - RECIP_M_W));

  // Valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  // Detect stage
  always_ff @(posedge clk) begin
    value <= in_value;
    tag[0] <= in_tag;
    position[0] <= leading_one;
    saturated[0] <= in_value == '0;
  end

  // Normalize and seed
  always_ff @(posedge clk) begin
    tag[1] <= tag[0];
    position[1] <= position[0];
    saturated[1] <= saturated[0];
    mantissa[1] <= normalized;
    z[1] <= recip_seed(normalized[RECIP_M_W-2-:RECIP_SEED_BITS]);
  end

  // Carry the operand and tag
  for (genvar stage = 2; stage < STAGES; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      tag[stage] <= tag[stage-1];
      position[stage] <= position[stage-1];
      saturated[stage] <= saturated[stage-1];
      mantissa[stage] <= mantissa[stage-1];
    end
  end

  for (genvar iteration = 0; iteration < RECIP_ITER; iteration++) begin : g_iteration
    localparam int unsigned FIRST = 2 + ITER_STAGES * iteration;

    // Multiply the mantissa by the estimate
    always_ff @(posedge clk) begin
      z[FIRST] <= z[FIRST-1];
      product[iteration] <= mantissa[FIRST-1] * z[FIRST-1];
    end

    // Subtract the scaled product from two
    always_ff @(posedge clk) begin
      z[FIRST+1] <= z[FIRST];
      delta[iteration] <= TWO - DELTA_W'(product[iteration] >> (RECIP_Z_FRAC - 1));
    end

    // Multiply the estimate by the correction
    always_ff @(posedge clk) begin
      z[FIRST+2] <= z[FIRST+1];
      update[iteration] <= z[FIRST+1] * delta[iteration];
    end

    // Round the new estimate
    always_ff @(posedge clk) begin
      z[FIRST+3] <= RECIP_Z_W'((update[iteration] + HALF) >> RECIP_Z_FRAC);
    end
  end

  assign out_valid = valid[STAGES-1];
  assign out_tag = tag[STAGES-1];
  assign out_saturated = saturated[STAGES-1];
  assign out_position = saturated[STAGES-1] ? '0 : position[STAGES-1];
  assign out_z = saturated[STAGES-1] ? Z_SATURATED : z[STAGES-1];

endmodule
