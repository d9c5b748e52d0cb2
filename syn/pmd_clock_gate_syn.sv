// K-best clock gate layout wrapper

module pmd_clock_gate_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned DATA_W = 16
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

    // Data through the gated domain
    input  logic [DATA_W-1:0] in_data,
    output logic [DATA_W-1:0] out_data
);

  logic              held_rst_n;
  logic [DATA_W-1:0] held_in_data;
  logic [DATA_W-1:0] gated_data;
  logic              gated_clk;

  // Register the reset and the data on the free-running clock
  always_ff @(posedge clk) begin
    held_rst_n   <= rst_n;
    held_in_data <= in_data;
  end

  pmd_gate_domain_syn #(
      .NT_MAX(NT_MAX)
  ) u_gate_domain (
      .clk               (clk),
      .rst_n             (held_rst_n),
      .re_issue          (re_issue),
      .llr_valid         (llr_valid),
      .group_take        (group_take),
      .group_param       (group_param),
      .force_enable      (force_enable),
      .info_valid        (info_valid),
      .info_ctx          (info_ctx),
      .info_k            (info_k),
      .info_zero_layer   (info_zero_layer),
      .retimed_valid     (retimed_valid),
      .retimed_ctx       (retimed_ctx),
      .retimed_k         (retimed_k),
      .retimed_zero_layer(retimed_zero_layer),
      .gated_clk         (gated_clk)
  );

  // Pass the data through the gated domain
  always_ff @(posedge gated_clk) begin
    gated_data <= held_in_data;
  end

  // Register the output on the free-running clock
  always_ff @(posedge clk) begin
    out_data <= gated_data;
  end

endmodule
