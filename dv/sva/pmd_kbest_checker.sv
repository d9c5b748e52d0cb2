// K-best level checker

module pmd_kbest_checker
  import pmd_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned ENGINE_W = 2,
    parameter int unsigned HDR_DEPTH = 8,
    parameter int unsigned LATENCY_FAST = KBEST_LEVEL_FAST,
    parameter int unsigned LATENCY_SLOW = KBEST_LEVEL_SLOW,
    localparam int unsigned COUNT_W = (HDR_DEPTH > 1 ? $clog2(HDR_DEPTH) : 1) + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                in_start      [LANES],
    input logic                in_hdr_valid,
    input logic [   ROB_W-1:0] in_seq,
    input logic                in_slow,
    input logic [ENGINE_W-1:0] in_engine,
    input logic                out_start     [LANES],
    input logic                out_hdr_valid,
    input logic [   ROB_W-1:0] out_seq,
    input logic                out_slow,
    input logic [   CTX_W-1:0] out_ctx,
    input logic [ COUNT_W-1:0] queue_count,
    input logic                next_hdr_valid,
    input logic [   CTX_W-1:0] next_ctx
);

  localparam int unsigned GAP_W = 6;

  logic [LANES-1:0] starts;
  logic [LANES-1:0] out_starts;
  logic [GAP_W-1:0] since_start[         LANES];
  logic             lane_slow  [         LANES];

  // Headers seen at the input, n cycles ago at index n
  logic             delay_valid[LATENCY_SLOW+1];
  logic             delay_slow [LATENCY_SLOW+1];
  logic [ROB_W-1:0] delay_seq  [LATENCY_SLOW+1];
  logic             due_fast;
  logic             due_slow;

  default clocking @(posedge clk);
  endclocking

  // A look-back that can reach a reset edge takes rst_n as well. The values sampled there
  // are those from before the reset, and the disable does not cover the cycle after it.
  default disable iff (!rst_n);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      starts[lane]     = in_start[lane];
      out_starts[lane] = out_start[lane];
    end
  end

  // Time each lane's previous RE
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n) begin
        since_start[lane] <= '1;
        lane_slow[lane]   <= 1'b0;
      end else if (starts[lane]) begin
        since_start[lane] <= '0;
        lane_slow[lane]   <= in_slow;
      end else if (since_start[lane] != '1) begin
        since_start[lane] <= since_start[lane] + 1'b1;
      end
    end
  end

  always_comb begin
    delay_valid[0] = in_hdr_valid;
    delay_slow[0]  = in_slow;
    delay_seq[0]   = in_seq;
  end

  always_ff @(posedge clk) begin
    for (int n = 1; n <= LATENCY_SLOW; n++) begin
      delay_slow[n] <= delay_slow[n-1];
      delay_seq[n]  <= delay_seq[n-1];
      if (!rst_n) begin
        delay_valid[n] <= 1'b0;
      end else begin
        delay_valid[n] <= delay_valid[n-1];
      end
    end
  end

  assign due_fast = delay_valid[LATENCY_FAST] && !delay_slow[LATENCY_FAST];
  assign due_slow = delay_valid[LATENCY_SLOW] && delay_slow[LATENCY_SLOW];

  // The header comes with the first parent on the RE's own lane
  header_on_its_lane :
  assert property (in_hdr_valid |-> starts == LANES'(1) << (32'(in_engine) % LANES))
  else $error("header of RE %0d without its lane's first parent", in_seq);

  parents_with_header :
  assert property (starts != '0 |-> in_hdr_valid)
  else $error("first parent without a header");

  // A lane takes a new RE only after the previous one's parents have all arrived
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lane_free :
    assert property (starts[lane] |->
        32'(since_start[lane]) + 1 >= (lane_slow[lane] ? K_MAX : K_FAST_MAX))
    else $error("lane %0d restarted %0d cycles after its previous RE", lane, since_start[lane] + 1);
  end

  // The level latency is fixed within a speed class
  fast_latency :
  assert property (due_fast |-> out_hdr_valid && !out_slow && out_seq == delay_seq[LATENCY_FAST])
  else $error("RE %0d missed its fixed latency", delay_seq[LATENCY_FAST]);

  slow_latency :
  assert property (due_slow |-> out_hdr_valid && out_slow && out_seq == delay_seq[LATENCY_SLOW])
  else $error("RE %0d missed its fixed latency", delay_seq[LATENCY_SLOW]);

  no_early_header :
  assert property (out_hdr_valid |-> due_fast || due_slow)
  else $error("RE %0d left a level off its fixed latency", out_seq);

  header_with_survivors :
  assert property (out_hdr_valid == (out_starts != '0))
  else $error("survivor header and first survivor apart");

  // The look-ahead for the row stores names the next header's context
  next_header_follows :
  assert property (next_hdr_valid |=> out_hdr_valid && out_ctx == $past(next_ctx))
  else $error("look-ahead context %0d, header context %0d", $past(next_ctx), out_ctx);

  header_announced :
  assert property (out_hdr_valid |-> $past(rst_n && next_hdr_valid))
  else $error("header without look-ahead");

  // The header queue holds every RE inside the level
  queue_bounded :
  assert property (32'(queue_count) <= HDR_DEPTH)
  else $error("header queue overflow");

  // Cover a class change inside the level
  fast_then_slow :
  cover property (in_hdr_valid && !in_slow ##[1:8] in_hdr_valid && in_slow);

  // Cover a full header queue
  queue_full :
  cover property (32'(queue_count) == HDR_DEPTH);

endmodule
