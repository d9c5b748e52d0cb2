// K-best clock enable

module pmd_kbest_gate
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic re_issue,
    input logic llr_valid,
    input logic group_take,
    input logic group_param,

    pmd_grp_info_if.sink   info,
    pmd_grp_info_if.source info_retimed,

    output logic enable
);

  localparam int unsigned FLIGHT_W = ROB_W + 1;
  localparam int unsigned WAITING_W = CTX_W + 1;

  logic [ FLIGHT_W-1:0] re_count;
  logic [ FLIGHT_W-1:0] re_count_next;
  logic [WAITING_W-1:0] group_count;
  logic [WAITING_W-1:0] group_count_next;

  // Count K-best REs from the RE issue to their LLR beat
  // The RE issue is the MVE latency ahead of the tree, so the count wakes the gate early.
  assign re_count_next = re_count + FLIGHT_W'(re_issue) - FLIGHT_W'(llr_valid);

  // Count K-best groups from the R inversion input to their parameter broadcast
  assign group_count_next = group_count + WAITING_W'(group_take) - WAITING_W'(group_param);

  // Register the enable from free-running state only
  // Reset leaves it low, because the gate's force input holds the clock on in reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_count    <= '0;
      group_count <= '0;
      enable      <= 1'b0;
    end else begin
      re_count    <= re_count_next;
      group_count <= group_count_next;
      enable      <= re_count_next != '0 || group_count_next != '0 || info.valid;
    end
  end

  // Delay the information broadcast by one cycle, the cycle the enable takes to open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_retimed.valid <= 1'b0;
    end else begin
      info_retimed.valid <= info.valid;
    end
    if (info.valid) begin
      info_retimed.ctx        <= info.ctx;
      info_retimed.k          <= info.k;
      info_retimed.zero_layer <= info.zero_layer;
    end
  end

  // Tie off the fields that the K-best domain does not read
  assign info_retimed.slot            = '0;
  assign info_retimed.job_id          = '0;
  assign info_retimed.group_index     = '0;
  assign info_retimed.layers          = '0;
  assign info_retimed.modulation      = MOD_QPSK;
  assign info_retimed.job_last        = 1'b0;
  assign info_retimed.malformed       = 1'b0;
  assign info_retimed.bus_error       = 1'b0;
  assign info_retimed.gain            = '0;
  assign info_retimed.clip            = '0;
  assign info_retimed.re_count        = '0;
  assign info_retimed.exponent        = '0;
  assign info_retimed.input_sat_count = '0;
  assign info_retimed.sigma_zero      = 1'b0;
  assign info_retimed.input_sat       = 1'b0;

  // The remaining source fields are read by units outside the K-best domain
  logic unused_info;
  assign unused_info = ^{info.slot, info.job_id, info.group_index, info.layers, info.modulation,
      info.job_last, info.malformed, info.bus_error, info.gain, info.clip, info.re_count,
      info.exponent, info.input_sat_count, info.sigma_zero, info.input_sat};

endmodule
