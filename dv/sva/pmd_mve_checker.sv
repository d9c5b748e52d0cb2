// Matrix-vector engine checker

module pmd_mve_checker
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned RE_INTERVAL = 4,
    parameter int unsigned LATENCY = 11
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     re_valid,
    input re_tag_t                  re_tag,
    input logic                     param_valid,
    input logic        [ CTX_W-1:0] param_ctx,
    input logic                     param_kbest,
    input logic                     out_valid,
    input re_tag_t                  out_tag,
    input logic signed [KB_Z_W-1:0] out_x_re   [NT_MAX],
    input logic signed [KB_Z_W-1:0] out_x_im   [NT_MAX]
);

  localparam int unsigned GAP_W = $clog2(LATENCY + RE_INTERVAL + 1);
  localparam logic signed [KB_Z_W-1:0] X_HIGH = KB_Z_W'((1 << (X_W - 1)) - 1);
  localparam logic signed [KB_Z_W-1:0] X_LOW = -KB_Z_W'(1 << (X_W - 1));

  localparam int unsigned COUNT_W = $clog2(LATENCY + 2);

  logic [CTX-1:0] loaded;
  logic [COUNT_W-1:0] in_flight[CTX];
  logic [CTX-1:0] kbest_of;
  logic [GAP_W-1:0] since_re;
  logic [GAP_W-1:0] since_param;
  logic [LATENCY-1:0] valid_history;
  re_tag_t tag_history[LATENCY];
  logic out_in_range;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Parameters held per context until its last RE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= '0;
    end else begin
      for (int ctx = 0; ctx < CTX; ctx++) begin
        if (param_valid && param_ctx == CTX_W'(ctx)) begin
          loaded[ctx] <= 1'b1;
        end else if (re_valid && re_tag.last && re_tag.ctx == CTX_W'(ctx)) begin
          loaded[ctx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (param_valid) begin
      kbest_of[param_ctx] <= param_kbest;
    end
  end

  // REs inside the engine per context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < CTX; ctx++) begin
        in_flight[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < CTX; ctx++) begin
        in_flight[ctx] <= in_flight[ctx] + COUNT_W'(re_valid && re_tag.ctx == CTX_W'(ctx)) -
            COUNT_W'(out_valid && out_tag.ctx == CTX_W'(ctx));
      end
    end
  end

  // Cycles since the last RE and the last broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_re    <= '1;
      since_param <= '1;
    end else begin
      if (re_valid) begin
        since_re <= GAP_W'(1);
      end else if (since_re != '1) begin
        since_re <= since_re + 1'b1;
      end
      if (param_valid) begin
        since_param <= GAP_W'(1);
      end else if (since_param != '1) begin
        since_param <= since_param + 1'b1;
      end
    end
  end

  // Keep the REs of the last LATENCY cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], re_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_history[0] <= re_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_history[stage] <= tag_history[stage-1];
    end
  end

  // Check every row against the LMMSE word
  always_comb begin
    out_in_range = 1'b1;
    for (int row = 0; row < NT_MAX; row++) begin
      if (out_x_re[row] > X_HIGH || out_x_re[row] < X_LOW ||
          out_x_im[row] > X_HIGH || out_x_im[row] < X_LOW) begin
        out_in_range = 1'b0;
      end
    end
  end

  // One RE per interval at most
  a_re_interval :
  assert property (re_valid |-> 32'(since_re) >= RE_INTERVAL)
  else $error("RE %0d cycles after the previous one", since_re);

  // No F read for a context without parameters
  a_parameters_arrived :
  assert property (re_valid |-> loaded[re_tag.ctx])
  else $error("RE for ctx %0d before its parameters", re_tag.ctx);

  a_tag_detector :
  assert property (re_valid |-> re_tag.kbest == kbest_of[re_tag.ctx])
  else $error("RE tag detector differs from the group parameters of ctx %0d", re_tag.ctx);

  // A context is rewritten only after its REs have left
  a_param_context_idle :
  assert property (param_valid |-> in_flight[param_ctx] == '0)
  else $error("parameters of ctx %0d replaced with its REs inside", param_ctx);

  // Broadcasts far enough apart for the staged copy to reach the RAM
  a_param_spacing :
  assert property (param_valid |-> 32'(since_param) >= NT_MAX)
  else $error("broadcast %0d cycles after the previous one", since_param);

  // Fixed latency, one result per RE with its tag
  a_latency :
  assert property (out_valid == valid_history[LATENCY-1])
  else
    $error(
        "MVE result %0s %0d cycles after an RE", out_valid ? "without an RE" : "missing", LATENCY
    );

  a_result_tag :
  assert property (out_valid |-> out_tag == tag_history[LATENCY-1])
  else $error("MVE result tag differs from its RE's");

  // LMMSE results within 16 bits
  a_lmmse_width :
  assert property (out_valid && !out_tag.kbest |-> out_in_range)
  else $error("LMMSE estimate outside 16 bits");

  c_staged_read :
  cover property (param_valid ##1 re_valid && re_tag.ctx == $past(param_ctx));

  c_full_rate :
  cover property (re_valid ##RE_INTERVAL re_valid);

endmodule
