// Reciprocal checker

module pmd_recip_checker
  import pmd_pkg::*;
#(
    parameter int unsigned TAG_W   = 4,
    parameter int unsigned LATENCY = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic [ RECIP_IN_W-1:0] in_value,
    input logic [      TAG_W-1:0] in_tag,
    input logic                   out_valid,
    input logic [  RECIP_Z_W-1:0] out_z,
    input logic [RECIP_POS_W-1:0] out_position,
    input logic                   out_saturated,
    input logic [      TAG_W-1:0] out_tag
);

  localparam logic [RECIP_Z_W-1:0] Z_LOW = RECIP_Z_W'(1) << (RECIP_Z_FRAC - 1);
  localparam logic [RECIP_Z_W-1:0] Z_HIGH = RECIP_Z_W'(1) << RECIP_Z_FRAC;

  logic [$clog2(LATENCY+1)-1:0] settled;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Count cycles since reset up to the latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (32'(settled) < LATENCY) begin
      settled <= settled + 1'b1;
    end
  end

  // Fixed latency with the tag
  a_latency :
  assert property (in_valid |-> ##LATENCY out_valid && out_tag == $past(in_tag, LATENCY))
  else $error("reciprocal result missing or tag changed after %0d cycles", LATENCY);

  a_no_spurious_result :
  assert property (out_valid && 32'(settled) == LATENCY |-> $past(in_valid, LATENCY))
  else $error("reciprocal result without an input %0d cycles earlier", LATENCY);

  // Saturation exactly for zero
  a_zero_saturates :
  assert property (in_valid && in_value == '0 |->
                   ##LATENCY out_saturated && out_z == '1 && out_position == '0)
  else $error("reciprocal of zero not saturated");

  a_saturation_only_for_zero :
  assert property (in_valid && in_value != '0 |-> ##LATENCY !out_saturated)
  else $error("reciprocal of a non-zero value saturated");

  // Mantissa of a non-zero input within [1/2, 1]
  a_mantissa_range :
  assert property (out_valid && !out_saturated |-> out_z >= Z_LOW && out_z <= Z_HIGH)
  else $error("reciprocal mantissa %0d outside [2^15, 2^16]", out_z);

  c_zero :
  cover property (in_valid && in_value == '0);

  c_back_to_back :
  cover property (in_valid ##1 in_valid);

endmodule
