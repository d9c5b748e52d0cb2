// K-best clock gate with its input registers

module pmd_gate_domain_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS
) (
    input logic clk,
    input logic rst_n,

    // Events from the neighbouring units and the register file
    input logic re_issue,
    input logic llr_valid,
    input logic group_take,
    input logic group_param,
    input logic force_enable,

    // Information broadcast, in and retimed
    input  logic              info_valid,
    input  logic [ CTX_W-1:0] info_ctx,
    input  logic [   K_W-1:0] info_k,
    input  logic [NT_MAX-1:0] info_zero_layer,
    output logic              retimed_valid,
    output logic [ CTX_W-1:0] retimed_ctx,
    output logic [   K_W-1:0] retimed_k,
    output logic [NT_MAX-1:0] retimed_zero_layer,

    output logic gated_clk
);

  logic held_re_issue;
  logic held_group_take;
  logic held_group_param;
  logic held_force_enable;
  logic gated_llr_valid;
  logic enable;
  logic hold;

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info_retimed (
      .clk  (gated_clk),
      .rst_n(rst_n)
  );

  // Register the terms launched on the free-running clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_group_param <= 1'b0;
    end else begin
      held_group_param <= group_param;
    end
    held_re_issue     <= re_issue;
    held_group_take   <= group_take;
    held_force_enable <= force_enable;
    info.valid        <= info_valid;
    info.ctx          <= info_ctx;
    info.k            <= info_k;
    info.zero_layer   <= info_zero_layer;
  end

  // Tie off the fields that the gate does not pass on
  assign info.slot            = '0;
  assign info.job_id          = '0;
  assign info.group_index     = '0;
  assign info.job_last        = 1'b0;
  assign info.malformed       = 1'b0;
  assign info.bus_error       = 1'b0;
  assign info.layers          = '0;
  assign info.modulation      = MOD_QPSK;
  assign info.gain            = '0;
  assign info.clip            = '0;
  assign info.re_count        = '0;
  assign info.exponent        = '0;
  assign info.input_sat_count = '0;
  assign info.sigma_zero      = 1'b0;
  assign info.input_sat       = 1'b0;

  // Launch the LLR valid and take the retimed broadcast on the gated clock
  always_ff @(posedge gated_clk) begin
    gated_llr_valid    <= llr_valid;
    retimed_valid      <= info_retimed.valid;
    retimed_ctx        <= info_retimed.ctx;
    retimed_k          <= info_retimed.k;
    retimed_zero_layer <= info_retimed.zero_layer;
  end

  pmd_kbest_gate u_kbest_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .re_issue    (held_re_issue),
      .llr_valid   (gated_llr_valid),
      .group_take  (held_group_take),
      .group_param (held_group_param),
      .info        (info),
      .info_retimed(info_retimed),
      .enable      (enable)
  );

  // Hold the clock on in reset, as the core does
  assign hold = held_force_enable || !rst_n;

  pmd_clock_gate u_clock_gate (
      .clk         (clk),
      .enable      (enable),
      .force_enable(hold),
      .gated_clk   (gated_clk)
  );

endmodule
