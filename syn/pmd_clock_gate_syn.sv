// K-best clock gate layout wrapper

module pmd_clock_gate_syn #(
    parameter int unsigned DATA_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Enable terms from the neighbouring units and the register file
    input logic active,
    input logic re_valid,
    input logic info_valid,
    input logic param_valid,
    input logic kbest_busy,
    input logic list_busy,
    input logic force_enable,

    // Data through the gated domain
    input  logic [DATA_W-1:0] in_data,
    output logic [DATA_W-1:0] out_data
);

  logic              held_rst_n;
  logic              held_active;
  logic              held_re_valid;
  logic              held_info_valid;
  logic              held_param_valid;
  logic              held_force_enable;
  logic [DATA_W-1:0] held_in_data;
  logic              gated_kbest_busy;
  logic              gated_list_busy;
  logic [DATA_W-1:0] gated_data;
  logic              enable;
  logic              gated_clk;

  // Register the terms launched on the free-running clock
  always_ff @(posedge clk) begin
    held_rst_n        <= rst_n;
    held_active       <= active;
    held_re_valid     <= re_valid;
    held_info_valid   <= info_valid;
    held_param_valid  <= param_valid;
    held_force_enable <= force_enable;
    held_in_data      <= in_data;
  end

  // Register the busy terms on the gated clock, as the K-best units launch them
  always_ff @(posedge gated_clk) begin
    gated_kbest_busy <= kbest_busy;
    gated_list_busy  <= list_busy;
    gated_data       <= held_in_data;
  end

  pmd_kbest_gate u_kbest_gate (
      .rst_n      (held_rst_n),
      .active     (held_active),
      .re_valid   (held_re_valid),
      .info_valid (held_info_valid),
      .param_valid(held_param_valid),
      .kbest_busy (gated_kbest_busy),
      .list_busy  (gated_list_busy),
      .enable     (enable)
  );

  pmd_clock_gate u_clock_gate (
      .clk         (clk),
      .enable      (enable),
      .force_enable(held_force_enable),
      .gated_clk   (gated_clk)
  );

  // Register the output on the free-running clock
  always_ff @(posedge clk) begin
    out_data <= gated_data;
  end

endmodule
