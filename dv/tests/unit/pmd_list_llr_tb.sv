// List LLR unit test top

module pmd_list_llr_tb
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned RE_INTERVAL = 4,
    localparam int unsigned DEPTH = 2 * NT_MAX,
    localparam int unsigned LANES = K_FAST_MAX / RE_INTERVAL,
    localparam int unsigned LEVEL_W = $clog2(PAM_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic [              LANES-1:0] in_start,
    input logic [              LANES-1:0] in_last,
    input logic [              LANES-1:0] in_valid,
    input logic [        LANES*PED_W-1:0] in_ped,
    input logic [LANES*DEPTH*LEVEL_W-1:0] in_path,
    input logic                           in_hdr_valid,
    input logic [    $bits(re_tag_t)-1:0] in_hdr_tag,
    input logic                           in_next_hdr_valid,
    input logic [              CTX_W-1:0] in_next_ctx,

    input logic                     param_valid,
    input logic [        CTX_W-1:0] param_ctx,
    input logic [    RECIP_Z_W-1:0] param_scale,
    input logic [SCALE_SHIFT_W-1:0] param_scale_shift,
    input logic [    PAM_MAX*4-1:0] param_axis_label,
    input logic [      Q_MAX*4-1:0] param_bit_map,

    output logic                         out_valid,
    output logic [  $bits(re_tag_t)-1:0] out_tag,
    output logic [NT_MAX*Q_MAX*LI_W-1:0] out_llr,
    output logic [     NT_MAX*Q_MAX-1:0] out_missing,
    output logic                         busy
);

  // Hold the unit in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checker would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  pmd_kbest_list_if #(
      .NT_MAX(NT_MAX),
      .LANES (LANES)
  ) final_list (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_grp_param_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) param (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_llr_if #(
      .NT_MAX(NT_MAX)
  ) detector (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  // Drive the final list
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      final_list.start[lane] = in_start[lane];
      final_list.last[lane]  = in_last[lane];
      final_list.valid[lane] = in_valid[lane];
      final_list.ped[lane]   = in_ped[lane*PED_W+:PED_W];
      final_list.path[lane]  = in_path[lane*DEPTH*LEVEL_W+:DEPTH*LEVEL_W];
    end
  end

  assign final_list.hdr_valid      = in_hdr_valid;
  assign final_list.hdr_tag        = re_tag_t'(in_hdr_tag);
  assign final_list.next_hdr_valid = in_next_hdr_valid;
  assign final_list.next_ctx       = in_next_ctx;

  // Drive the group parameter broadcast, with other layers' scales that must be ignored
  assign param.valid               = param_valid;
  assign param.store               = {PARAM_UNITS{param_valid}};
  assign param.ctx                 = param_ctx;
  assign param.kbest               = 1'b1;
  assign param.rank_deficient      = 1'b0;
  assign param.recip_sat           = 1'b0;
  assign param.mve_shift           = '0;
  assign param.ped_shift           = '0;
  assign param.axis_label          = param_axis_label;
  assign param.bit_map             = param_bit_map;

  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      param.perm[row]        = param.LAYER_W'(row);
      param.beta[row]        = '0;
      param.scale[row]       = (row == 0) ? param_scale : ~param_scale;
      param.scale_shift[row] = (row == 0) ? param_scale_shift : ~param_scale_shift;
      for (int column = 0; column < NR; column++) begin
        param.f_re[row][column] = '0;
        param.f_im[row][column] = '0;
      end
      for (int column = 0; column < NT_MAX; column++) begin
        param.kb_r_re[row][column] = '0;
        param.kb_r_im[row][column] = '0;
      end
    end
  end

  pmd_list_llr #(
      .NT_MAX     (NT_MAX),
      .RE_INTERVAL(RE_INTERVAL)
  ) u_list_llr (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .in   (final_list),
      .param(param),
      .out  (detector)
  );

  // Count REs from the first candidate to the LLRs
  localparam int unsigned COUNT_W = 8;

  logic [COUNT_W-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + COUNT_W'(final_list.hdr_valid) - COUNT_W'(detector.valid);
    end
  end

  assign busy = in_flight != '0;

  // Pack the LLR interface
  assign out_valid = detector.valid;
  assign out_tag = detector.tag;

  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      for (int b = 0; b < Q_MAX; b++) begin
        out_llr[(layer*Q_MAX+b)*LI_W+:LI_W] = detector.llr[layer][b];
        out_missing[layer*Q_MAX+b]          = detector.missing[layer][b];
      end
    end
  end

endmodule
