// Group context ownership checker

module pmd_context_checker
  import pmd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             info_valid,
    input logic [CTX_W-1:0] info_ctx,
    input logic             ctx_free
);

  logic             reset_seen;
  logic             checking;

  // Contexts held, from their broadcast to their release, oldest first
  logic [  CTX-1:0] owned;
  logic [CTX_W-1:0] oldest;
  logic [  CTX_W:0] count;
  logic [CTX_W-1:0] next_expected;

  // Check expressions, one per property
  logic             unowned_ok;
  logic             order_ok;
  logic             count_ok;
  logic             release_ok;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking      = rst_n && reset_seen;
  assign next_expected = oldest + CTX_W'(count);

  // Take each broadcast context and release the oldest on a free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned  <= '0;
      oldest <= '0;
      count  <= '0;
    end else begin
      if (ctx_free && count != '0) begin
        owned[oldest] <= 1'b0;
        oldest        <= oldest + 1'b1;
      end
      if (info_valid) begin
        owned[info_ctx] <= 1'b1;
      end
      count <= count + (CTX_W + 1)'(info_valid) - (CTX_W + 1)'(ctx_free && count != '0);
    end
  end

  assign unowned_ok = !info_valid || !owned[info_ctx];
  assign order_ok   = !info_valid || info_ctx == next_expected;
  assign count_ok   = 32'(count) <= CTX;
  assign release_ok = !ctx_free || count != '0;

  // A context is given to one group at a time, in order
  a_context_unowned :
  assert property (@(posedge clk) !checking || unowned_ok)
  else $error("context %0d allocated while held", info_ctx);

  a_context_order :
  assert property (@(posedge clk) !checking || order_ok)
  else $error("context %0d allocated, expected %0d", info_ctx, next_expected);

  a_context_count :
  assert property (@(posedge clk) !checking || count_ok)
  else $error("%0d contexts held", count);

  // The packer frees only a context it holds
  a_context_release_held :
  assert property (@(posedge clk) !checking || release_ok)
  else $error("context freed while none is held");

  c_contexts_full :
  cover property (@(posedge clk) checking && 32'(count) == CTX);

  c_context_wrap :
  cover property (@(posedge clk) checking && info_valid && info_ctx == '0 && oldest != '0);

endmodule
