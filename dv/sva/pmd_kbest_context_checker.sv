// K-best context checker

module pmd_kbest_context_checker
  import pmd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             info_valid,
    input logic [CTX_W-1:0] info_ctx,
    input logic             param_valid,
    input logic [CTX_W-1:0] param_ctx,
    input logic             re_valid,
    input logic             re_kbest,
    input logic [CTX_W-1:0] re_ctx
);

  logic [CTX-1:0] waiting;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Track the contexts that wait for their parameters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      if (param_valid) begin
        waiting[param_ctx] <= 1'b0;
      end
      if (info_valid) begin
        waiting[info_ctx] <= 1'b1;
      end
    end
  end

  // Take one parameter broadcast per information broadcast
  // The unit permutes the zero-layer mask in place, so a second broadcast would permute it
  // twice.
  params_after_info :
  assert property (param_valid |-> waiting[param_ctx])
  else $error("parameters for context %0d without a new information broadcast", param_ctx);

  // Keep the two broadcasts of a context in separate cycles
  broadcasts_apart :
  assert property (param_valid && info_valid |-> param_ctx != info_ctx)
  else $error("information and parameters of context %0d in one cycle", param_ctx);

  // Take no RE of a context before its parameters, because the mask is permuted on arrival
  re_after_params :
  assert property (re_valid && re_kbest |-> !waiting[re_ctx])
  else $error("K-best RE of context %0d before its parameters", re_ctx);

endmodule
