// RE issue checker

module pmd_re_issue_checker #(
    parameter int unsigned RE_INTERVAL = 4
) (
    input logic clk,
    input logic rst_n,

    // Broadcasts and releases
    input logic                                info_valid,
    input logic          [ pmd_pkg::CTX_W-1:0] info_ctx,
    input logic                                info_malformed,
    input logic          [pmd_pkg::SLOT_W-1:0] info_slot,
    input logic          [                3:0] info_layers,
    input pmd_pkg::mod_e                       info_modulation,
    input logic                                param_valid,
    input logic          [ pmd_pkg::CTX_W-1:0] param_ctx,
    input logic                                rob_free,

    // Issued REs
    input logic                               re_valid,
    input logic          [pmd_pkg::CTX_W-1:0] re_ctx,
    input logic                               re_last,
    input logic          [               3:0] re_layers,
    input pmd_pkg::mod_e                      re_modulation,
    input logic          [  pmd_pkg::CTX-1:0] held,
    input logic                               issue,
    input logic                               cut,
    input logic          [pmd_pkg::CTX_W-1:0] current,
    input logic          [pmd_pkg::SLOTS-1:0] job_aborted,

    // RE buffer
    input logic [pmd_pkg::RE_BUF_W:0] read_pointer,
    input logic [pmd_pkg::RE_BUF_W:0] commit_pointer
);

  import pmd_pkg::*;

  localparam int unsigned SINCE_W = $clog2(RE_INTERVAL + 1);

  logic [CTX-1:0] allocated;
  logic [CTX-1:0] malformed;
  logic [CTX-1:0] parameters;
  logic [SLOT_W-1:0] ctx_slot[CTX];
  logic [3:0] ctx_layers[CTX];
  mod_e ctx_modulation[CTX];

  // Cut contexts, delayed past the three issue stages so that REs in flight still match
  logic [2:0] cut_delay;
  logic [CTX_W-1:0] cut_ctx_delay[3];
  logic [ROB_W:0] in_flight;
  logic [SINCE_W-1:0] since;

  default clocking @(posedge clk);
  endclocking

  // Skip time 0, where random initial values can show a clock edge before reset is driven
  default disable iff (!rst_n || $time == 0);

  // Shadow of each context from the broadcasts to its last RE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated  <= '0;
      parameters <= '0;
      in_flight  <= '0;
      cut_delay  <= '0;
      since      <= SINCE_W'(RE_INTERVAL);
    end else begin
      if (re_valid && re_last) begin
        allocated[re_ctx]  <= 1'b0;
        parameters[re_ctx] <= 1'b0;
      end
      cut_delay <= {cut_delay[1:0], cut};
      if (cut_delay[2]) begin
        allocated[cut_ctx_delay[2]]  <= 1'b0;
        parameters[cut_ctx_delay[2]] <= 1'b0;
      end
      if (info_valid && info_malformed) begin
        allocated[info_ctx] <= 1'b0;
      end else if (info_valid) begin
        allocated[info_ctx] <= 1'b1;
      end
      if (param_valid) begin
        parameters[param_ctx] <= 1'b1;
      end
      in_flight <= in_flight + (ROB_W + 1)'(re_valid) - (ROB_W + 1)'(rob_free);
      if (re_valid) begin
        since <= SINCE_W'(1);
      end else if (since != SINCE_W'(RE_INTERVAL)) begin
        since <= since + 1'b1;
      end
    end
    if (info_valid) begin
      malformed[info_ctx] <= info_malformed;
      ctx_slot[info_ctx] <= info_slot;
      ctx_layers[info_ctx] <= info_layers;
      ctx_modulation[info_ctx] <= info_modulation;
    end
    cut_ctx_delay[0] <= current;
    cut_ctx_delay[1] <= cut_ctx_delay[0];
    cut_ctx_delay[2] <= cut_ctx_delay[1];
  end

  // One RE per interval at most
  a_interval :
  assert property (re_valid |-> since == SINCE_W'(RE_INTERVAL))
  else $error("RE %0d cycles after the previous one", since);

  // No RE before its group's parameters, and none of a malformed group
  a_parameters_first :
  assert property (re_valid |-> parameters[re_ctx])
  else $error("RE of context %0d issued before its parameters", re_ctx);

  a_not_malformed :
  assert property (re_valid |-> allocated[re_ctx] && !malformed[re_ctx])
  else $error("RE of context %0d, which holds no group with REs", re_ctx);

  // Layer count and modulation in the tag, which the detectors and the packer read
  a_tag_group :
  assert property (re_valid |-> re_layers == ctx_layers[re_ctx] &&
      re_modulation == ctx_modulation[re_ctx])
  else
    $error(
        "RE of context %0d tagged with %0d layers and modulation %0d",
        re_ctx,
        re_layers,
        re_modulation
    );

  a_parameters_of_group :
  assert property (param_valid |-> allocated[param_ctx] && !malformed[param_ctx])
  else $error("parameters for context %0d, which holds no group with REs", param_ctx);

  // A context is broadcast again only once the issue has let it go
  a_info_free_context :
  assert property (info_valid |-> !held[info_ctx])
  else $error("context %0d broadcast while the issue still holds it", info_ctx);

  // Aborted groups get no further RE, and are let go only after their parameters
  a_no_issue_aborted :
  assert property (issue |-> !job_aborted[ctx_slot[current]])
  else $error("RE of context %0d issued after its job was aborted", current);

  a_cut_after_parameters :
  assert property (cut |-> allocated[current] && parameters[current] &&
      job_aborted[ctx_slot[current]])
  else $error("context %0d cut before its parameters or without an abort", current);

  c_cut :
  cover property (cut);

  // Reorder-buffer credits
  a_credits :
  assert property (in_flight <= (ROB_W + 1)'(ROB_DEPTH))
  else $error("%0d REs in flight", in_flight);

  a_rob_free_of_issued :
  assert property (rob_free |-> in_flight != '0)
  else $error("reorder-buffer entry freed with none in flight");

  // Reads stay behind the committed REs
  a_read_committed :
  assert property (issue |-> commit_pointer != read_pointer)
  else $error("RE read beyond the committed groups");

  a_read_behind_commit :
  assert property ((commit_pointer - read_pointer) <= (RE_BUF_W + 1)'(RE_BUF_DEPTH))
  else $error("RE buffer read pointer passed the committed groups");

  c_credits_exhausted :
  cover property (in_flight == (ROB_W + 1)'(ROB_DEPTH));

endmodule
