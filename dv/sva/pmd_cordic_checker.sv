// CORDIC lane checker

module pmd_cordic_checker
  import pmd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       stage_valid[CORDIC_ITER+1],
    input logic signed [CORDIC_W-1:0] stage_x    [CORDIC_ITER+1],
    input logic signed [CORDIC_W-1:0] stage_y    [CORDIC_ITER+1]
);

  localparam int unsigned WIDE_W = CORDIC_W + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Each micro-rotation stays inside the lane word, so no sum wraps
  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_iteration
    logic signed [WIDE_W-1:0] x_up;
    logic signed [WIDE_W-1:0] x_down;
    logic signed [WIDE_W-1:0] y_up;
    logic signed [WIDE_W-1:0] y_down;
    logic                     valid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid <= 1'b0;
      end else begin
        valid <= stage_valid[i];
      end
      x_up   <= WIDE_W'(stage_x[i]) + WIDE_W'(stage_y[i] >>> i);
      x_down <= WIDE_W'(stage_x[i]) - WIDE_W'(stage_y[i] >>> i);
      y_up   <= WIDE_W'(stage_y[i]) - WIDE_W'(stage_x[i] >>> i);
      y_down <= WIDE_W'(stage_y[i]) + WIDE_W'(stage_x[i] >>> i);
    end

    a_lane_range :
    assert property (valid |-> (WIDE_W'(stage_x[i+1]) == x_up && WIDE_W'(stage_y[i+1]) == y_up)
        || (WIDE_W'(stage_x[i+1]) == x_down && WIDE_W'(stage_y[i+1]) == y_down))
    else $error("CORDIC lane value leaves %0d bits at micro-rotation %0d", CORDIC_W, i);
  end

endmodule
