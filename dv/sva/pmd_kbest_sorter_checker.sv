// K-best engine checker

module pmd_kbest_sorter_checker
  import pmd_pkg::*;
#(
    parameter int unsigned LEVEL_W = 3,
    parameter int unsigned PARENTS = K_MAX
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] phase,
    input logic               load_start,
    input logic               loading,
    input logic               incoming_valid,
    input logic [    K_W-2:0] incoming_parent,
    input logic               popping,
    input logic [    K_W-2:0] count,
    input logic               skip,
    input logic [    K_W-1:0] survivors,
    input logic               top_valid,
    input logic [  PED_W-1:0] top_ped,
    input logic [    K_W-2:0] top_parent,
    input logic [LEVEL_W-1:0] top_rank
);

  localparam int unsigned KEY_W = PED_W + K_W - 1 + LEVEL_W;

  logic             taken;
  logic [KEY_W-1:0] key;

  default clocking @(posedge clk);
  endclocking

  // A look-back that can reach a reset edge takes rst_n as well. The values sampled there
  // are those from before the reset, and the disable does not cover the cycle after it.
  default disable iff (!rst_n);

  assign taken = popping && K_W'(count) < survivors;
  assign key   = {skip ? '0 : top_ped, top_parent, top_rank};

  // An engine is loaded only when idle
  engine_free_at_load :
  assert property (load_start |-> phase == 2'd0)
  else $error("engine loaded while busy");

  // The count rests at zero between lists
  count_zero_when_idle :
  assert property (phase == 2'd0 |-> count == '0)
  else $error("count %0d in the idle phase", count);

  // Every valid parent has a head and a row
  parents_within_bound :
  assert property (loading && incoming_valid |-> 32'(incoming_parent) < PARENTS)
  else $error("parent %0d beyond the level's %0d parents", incoming_parent, PARENTS);

  // The heads never run dry before the survivors are taken
  heads_cover_survivors :
  assert property (taken |-> top_valid)
  else $error("survivor %0d popped from an empty engine", count);

  // Survivors leave in strictly ascending key order, keys being unique
  survivors_ascending :
  assert property ($past(rst_n) && taken && count != '0 |-> key > $past(key))
  else $error("survivor %0d out of key order", count);

  // Cover a sorted and a skipped level
  sorted_level :
  cover property (taken && count == 4'd3 && !skip);

  skipped_level :
  cover property (taken && count == 4'd1 && skip);

endmodule
