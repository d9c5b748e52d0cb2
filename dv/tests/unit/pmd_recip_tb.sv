// Reciprocal test top

module pmd_recip_tb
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

  // Hold the unit in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checker would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  pmd_recip #(
      .TAG_W(TAG_W)
  ) u_recip (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .in_valid     (in_valid),
      .in_value     (in_value),
      .in_tag       (in_tag),
      .out_valid    (out_valid),
      .out_z        (out_z),
      .out_position (out_position),
      .out_saturated(out_saturated),
      .out_tag      (out_tag)
  );

endmodule
