// LMMSE LLR unit checker

module pmd_lmmse_llr_checker
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX  = 4,
    parameter int unsigned LATENCY = NT_MAX + 11
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input re_tag_t                  in_tag,
    input logic signed [KB_Z_W-1:0] in_x_re    [NT_MAX],
    input logic signed [KB_Z_W-1:0] in_x_im    [NT_MAX],
    input logic                     param_valid,
    input logic        [ CTX_W-1:0] param_ctx,
    input logic                     out_valid,
    input re_tag_t                  out_tag,
    input logic                     out_missing[NT_MAX][Q_MAX]
);

  localparam int unsigned FLIGHT_W = $clog2(LATENCY / NT_MAX + 2);

  logic                   accept;
  logic                   x_in_range;
  logic                   missing_any;
  logic    [FLIGHT_W-1:0] in_flight    [    CTX];
  logic    [ LATENCY-1:0] accept_delay;
  re_tag_t                tag_delay    [LATENCY];

  assign accept = in_valid && !in_tag.kbest;

  always_comb begin
    x_in_range  = 1'b1;
    missing_any = 1'b0;
    for (int layer = 0; layer < NT_MAX; layer++) begin
      x_in_range &= $signed(in_x_re[layer]) == $signed(KB_Z_W'($signed(in_x_re[layer][X_W-1:0])));
      x_in_range &= $signed(in_x_im[layer]) == $signed(KB_Z_W'($signed(in_x_im[layer][X_W-1:0])));
      for (int b = 0; b < Q_MAX; b++) begin
        missing_any |= out_missing[layer][b];
      end
    end
  end

  // Count REs of each context between input and output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < CTX; ctx++) begin
        in_flight[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < CTX; ctx++) begin
        in_flight[ctx] <= in_flight[ctx]
            + FLIGHT_W'(accept && 32'(in_tag.ctx) == ctx)
            - FLIGHT_W'(out_valid && 32'(out_tag.ctx) == ctx);
      end
    end
  end

  // Delay accepted REs by the unit's latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_delay <= '0;
    end else begin
      accept_delay <= {accept_delay[LATENCY-2:0], accept};
    end
    tag_delay[0] <= in_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_delay[stage] <= tag_delay[stage-1];
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Control outputs known
  a_out_valid_known :
  assert property (!$isunknown(out_valid))
  else $error("out.valid unknown");

  a_accept_known :
  assert property (!$isunknown(in_valid) && (!in_valid || !$isunknown(in_tag)))
  else $error("input valid or tag unknown");

  // One RE per layer walk
  a_accept_spacing :
  assert property (accept |=> !accept [* NT_MAX - 1])
  else $error("LMMSE REs closer than %0d cycles", NT_MAX);

  // LMMSE estimates fit their 16-bit word
  a_x_range :
  assert property (accept |-> x_in_range)
  else $error("x of an LMMSE RE beyond %0d bits", X_W);

  // Layer count and modulation of the group come with the tag
  a_tag_group :
  assert property (accept |-> in_tag.layers != '0 && 32'(in_tag.layers) <= NT_MAX &&
      in_tag.modulation inside {MOD_QPSK, MOD_QAM16, MOD_QAM64})
  else $error("RE tag with %0d layers and modulation %0d", in_tag.layers, in_tag.modulation);

  // Fixed latency, tag carried through
  a_latency :
  assert property (out_valid == accept_delay[LATENCY-1])
  else $error("LLR output does not follow an accepted RE by %0d cycles", LATENCY);

  a_tag :
  assert property (out_valid |-> out_tag == tag_delay[LATENCY-1])
  else $error("LLR output tag %h, expected %h", out_tag, tag_delay[LATENCY-1]);

  // LMMSE never misses a hypothesis
  a_no_missing :
  assert property (out_valid |-> !missing_any)
  else $error("LMMSE LLR flagged missing");

  // No context is rewritten under its own REs. An RE whose LLRs are on the
  // output in this cycle no longer reads its context.
  a_param_not_in_flight :
  assert property (param_valid |->
      in_flight[param_ctx] == FLIGHT_W'(out_valid && out_tag.ctx == param_ctx))
  else $error("parameters of context %0d rewritten with REs in flight", param_ctx);

  c_back_to_back :
  cover property (accept ##NT_MAX accept);

  c_kbest_skipped :
  cover property (in_valid && in_tag.kbest);

endmodule
