// R inversion checker

module pmd_rinv_checker
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned GROUP_PERIOD = 48,
    parameter int unsigned INDEX_W = 3,
    parameter int unsigned STEP_W = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      CTX_W-1:0] in_ctx,
    input logic                   in_kbest,
    input logic [            3:0] in_layers,
    input logic                   param_valid,
    input logic [      CTX_W-1:0] param_ctx,
    input logic                   param_kbest,
    input logic [MVE_SHIFT_W-1:0] param_mve_shift,
    input logic [PED_SHIFT_W-1:0] param_ped_shift,
    input logic                   prep_result,
    input logic [     STEP_W-1:0] prep_step,
    input logic [    INDEX_W-1:0] prep_returned,
    input logic [    INDEX_W-1:0] prep_expected,
    input logic                   inverse_write,
    input logic                   inverse_written
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned LATENCY_BOUND = 3 * GROUP_PERIOD;
  localparam int unsigned SPACING_W = $clog2(NT_MAX + 1);

  logic [CTX_W:0] expected[DEPTH];
  logic [POINTER_W:0] write_pointer;
  logic [POINTER_W:0] read_pointer;
  logic [POINTER_W:0] held;
  logic [SPACING_W-1:0] since_broadcast;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Track accepted groups in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
    end else begin
      if (in_valid && in_ready) begin
        expected[write_pointer[POINTER_W-1:0]] <= {in_kbest, in_ctx};
        write_pointer <= write_pointer + 1'b1;
      end
      if (param_valid) begin
        read_pointer <= read_pointer + 1'b1;
      end
    end
  end

  assign held = write_pointer - read_pointer;

  // Count cycles since the last broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_broadcast <= '1;
    end else if (param_valid) begin
      since_broadcast <= SPACING_W'(1);
    end else if (32'(since_broadcast) < NT_MAX) begin
      since_broadcast <= since_broadcast + 1'b1;
    end
  end

  // Input handshake held by the selector
  a_in_valid_held :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_ctx) && $stable(in_kbest))
  else $error("selector result withdrawn or changed before it was taken");

  a_in_layers :
  assert property (in_valid |-> in_layers != '0 && 32'(in_layers) <= NT_MAX)
  else $error("group with %0d layers", in_layers);

  // One-cycle broadcasts, in order
  a_broadcast_pulse :
  assert property (param_valid |=> !param_valid)
  else $error("parameter broadcast held for two cycles");

  a_broadcast_spacing :
  assert property (param_valid |-> 32'(since_broadcast) >= NT_MAX)
  else $error("broadcast %0d cycles after the previous one", since_broadcast);

  a_broadcast_in_order :
  assert property (param_valid |->
                   held != '0 && {param_kbest, param_ctx} == expected[read_pointer[POINTER_W-1:0]])
  else $error("parameters of ctx %0d broadcast out of order", param_ctx);

  a_groups_inside :
  assert property (32'(held) <= 3)
  else $error("%0d groups inside R inversion", held);

  a_broadcast_bound :
  assert property (in_valid && in_ready |-> ##[1:LATENCY_BOUND] param_valid)
  else $error("no broadcast within %0d cycles of taking a group", LATENCY_BOUND);

  // Detector-specific shifts
  a_kbest_shifts :
  assert property (param_valid && param_kbest |-> param_mve_shift == MVE_SHIFT_W'(20))
  else $error("K-best group with MVE shift %0d", param_mve_shift);

  a_lmmse_shifts :
  assert property (param_valid && !param_kbest |->
                   param_mve_shift >= MVE_SHIFT_W'(9) && param_mve_shift <= MVE_SHIFT_W'(25) &&
                   param_ped_shift == '0)
  else $error("LMMSE group with MVE shift %0d", param_mve_shift);

  // Reciprocal results arrive after the reference exponent has settled, and no more than asked
  a_prep_result_settled :
  assert property (prep_result |-> 32'(prep_step) >= 2 && prep_returned < prep_expected)
  else $error("unexpected reciprocal result in the prep stage");

  // Every entry of the inverse is computed once
  a_inverse_write_once :
  assert property (inverse_write |-> !inverse_written)
  else $error("inverse entry written twice");

  c_three_inside :
  cover property (held == 3);

  c_kbest_after_lmmse :
  cover property (param_valid && !param_kbest ##[1:$] param_valid && param_kbest);

endmodule
