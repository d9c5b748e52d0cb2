// K-best expander checker

module pmd_kbest_expand_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       in_start,
    input logic [6:0] stage_start
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Keep the lane's RE settings until its first parent has loaded every stage
  // Each stage loads the settings it reads as the first parent passes, so a lane that
  // starts its next RE earlier would hand the new settings to the old RE's parents.
  lane_held_for_stages :
  assert property (in_start |-> stage_start == '0)
  else $error("lane restarted with the previous RE's first parent in stages %b", stage_start);

endmodule
