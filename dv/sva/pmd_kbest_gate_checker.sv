// K-best clock gate checker

module pmd_kbest_gate_checker #(
    parameter int unsigned LANES = 4,
    parameter int unsigned WAKE_LEAD = 11
) (
    input logic clk,
    input logic gated_clk,
    input logic rst_n,
    input logic clk_force,
    input logic enable,
    input logic hold,
    input logic re_issue,
    input logic accept,
    input logic info_valid,
    input logic group_take,
    input logic group_param,
    input logic list_hdr_valid,
    input logic list_valid    [LANES],
    input logic list_last     [LANES],
    input logic llr_valid
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned OPEN_W = $clog2(WAKE_LEAD + 1);

  logic               open;
  logic [ OPEN_W-1:0] open_cycles;
  logic [COUNT_W-1:0] issued;
  logic [COUNT_W-1:0] groups;
  logic [COUNT_W-1:0] in_tree;
  logic [COUNT_W-1:0] in_list;
  logic               any_valid;
  logic               any_last;

  // The gate passes the clock edge that ends a cycle in which it is open
  assign open = enable || hold;

  // Count the cycles the enable has been high, up to the lead
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      open_cycles <= '0;
    end else if (32'(open_cycles) < WAKE_LEAD) begin
      open_cycles <= open_cycles + 1'b1;
    end
  end

  // Count K-best REs and groups on the free clock, from their announcements
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      groups <= '0;
    end else begin
      issued <= issued + COUNT_W'(re_issue) - COUNT_W'(llr_valid);
      groups <= groups + COUNT_W'(group_take) - COUNT_W'(group_param);
    end
  end

  always_comb begin
    any_valid = 1'b0;
    any_last  = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      any_valid |= list_valid[lane];
      any_last |= list_last[lane];
    end
  end

  // Count REs inside the tree and the list LLR unit on the gated clock
  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      in_tree <= '0;
      in_list <= '0;
    end else begin
      in_tree <= in_tree + COUNT_W'(accept) - COUNT_W'(any_last);
      in_list <= in_list + COUNT_W'(list_hdr_valid) - COUNT_W'(llr_valid);
    end
  end

  default clocking @(posedge clk);
  endclocking

  // A look-back that can reach a reset edge takes rst_n as well. The values sampled there
  // are those from before the reset, and the disable does not cover the cycle after it.
  default disable iff (!rst_n);

  // Reset and the force bit hold the gate open
  a_hold :
  assert property (disable iff (1'b0) (!rst_n || clk_force) |-> hold)
  else $error("gate not held open in reset or by KBEST_CLK_FORCE");

  // Nothing else holds the gate open, so that it can close
  a_hold_only_forced :
  assert property (disable iff (1'b0) hold |-> !rst_n || clk_force)
  else $error("gate held open out of reset without KBEST_CLK_FORCE");

  a_enable_known :
  assert property (!$isunknown(enable))
  else $error("gate enable unknown");

  // Open in the cycle after a K-best RE leaves the RE issue, and for the whole MVE latency
  a_open_after_issue :
  assert property (re_issue |=> enable)
  else $error("gate closed in the cycle after a K-best RE was issued");

  a_open_before_re :
  assert property (accept |-> 32'(open_cycles) >= WAKE_LEAD)
  else $error("K-best RE with the gate open for only %0d cycles", open_cycles);

  // Open for every input and output of the gated domain
  a_open_for_info :
  assert property (info_valid |-> enable)
  else $error("information broadcast into the K-best domain with the gate closed");

  a_open_for_param :
  assert property (group_param |-> enable)
  else $error("K-best parameter broadcast with the gate closed");

  a_open_for_llr :
  assert property (llr_valid |-> enable)
  else $error("list LLR beat with the gate closed, which would repeat it");

  a_no_valid_closed :
  assert property (!open |-> !accept && !list_hdr_valid && !any_valid && !llr_valid)
  else $error("K-best domain valid with the gate closed");

  // Close only when the tree and the list LLR unit are empty
  a_empty_when_closed :
  assert property (!open |-> in_tree == '0 && in_list == '0)
  else
    $error("gate closed with %0d REs in the tree and %0d in the list LLR unit", in_tree, in_list);

  // Close in the cycle after the last LLR beat, parameter or information broadcast
  a_close_after_last :
  assert property ($past(rst_n) && $fell(enable) |-> $past(llr_valid || group_param || info_valid))
  else $error("gate closed without a last beat in the cycle before");

  // Every count announcement is matched
  a_llr_of_issued :
  assert property (llr_valid |-> issued != '0)
  else $error("list LLR beat without a K-best RE issued");

  a_param_of_taken :
  assert property (group_param |-> groups != '0)
  else $error("K-best parameter broadcast without a K-best group taken by the R inversion");

  c_gate_closes :
  cover property ($past(rst_n) && $fell(enable));

  c_re_after_idle :
  cover property (re_issue && $past(rst_n && !enable));

endmodule
