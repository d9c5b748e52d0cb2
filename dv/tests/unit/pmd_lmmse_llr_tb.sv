// LMMSE LLR unit test top

module pmd_lmmse_llr_tb
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input logic [$bits(re_tag_t)-1:0] in_tag,
    input logic [  NT_MAX*KB_Z_W-1:0] in_x_re,
    input logic [  NT_MAX*KB_Z_W-1:0] in_x_im,

    input logic                            param_valid,
    input logic [               CTX_W-1:0] param_ctx,
    input logic [       NT_MAX*BETA_W-1:0] param_beta,
    input logic [    NT_MAX*RECIP_Z_W-1:0] param_scale,
    input logic [NT_MAX*SCALE_SHIFT_W-1:0] param_scale_shift,
    input logic [           PAM_MAX*4-1:0] param_axis_label,
    input logic [             Q_MAX*4-1:0] param_bit_map,

    output logic                         out_valid,
    output logic [  $bits(re_tag_t)-1:0] out_tag,
    output logic [NT_MAX*Q_MAX*LI_W-1:0] out_llr,
    output logic [     NT_MAX*Q_MAX-1:0] out_missing
);

  // Hold the unit in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checker would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  pmd_vec_if #(
      .NT_MAX(NT_MAX)
  ) vec (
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

  // Unpack the RE vector
  assign vec.valid = in_valid;
  assign vec.tag   = re_tag_t'(in_tag);

  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      vec.x_re[layer] = in_x_re[layer*KB_Z_W+:KB_Z_W];
      vec.x_im[layer] = in_x_im[layer*KB_Z_W+:KB_Z_W];
    end
  end

  // Drive the group parameter broadcast
  assign param.valid          = param_valid;
  assign param.store          = {PARAM_UNITS{param_valid}};
  assign param.ctx            = param_ctx;
  assign param.kbest          = 1'b0;
  assign param.rank_deficient = 1'b0;
  assign param.recip_sat      = 1'b0;
  assign param.mve_shift      = '0;
  assign param.ped_shift      = '0;
  assign param.axis_label     = param_axis_label;
  assign param.bit_map        = param_bit_map;

  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      param.perm[row]        = param.LAYER_W'(row);
      param.beta[row]        = param_beta[row*BETA_W+:BETA_W];
      param.scale[row]       = param_scale[row*RECIP_Z_W+:RECIP_Z_W];
      param.scale_shift[row] = param_scale_shift[row*SCALE_SHIFT_W+:SCALE_SHIFT_W];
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

  pmd_lmmse_llr #(
      .NT_MAX(NT_MAX)
  ) u_lmmse_llr (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .in   (vec),
      .param(param),
      .out  (detector)
  );

  // Pack the LLR interface
  assign out_valid = detector.valid;
  assign out_tag   = detector.tag;

  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      for (int b = 0; b < Q_MAX; b++) begin
        out_llr[(layer*Q_MAX+b)*LI_W+:LI_W] = detector.llr[layer][b];
        out_missing[layer*Q_MAX+b]          = detector.missing[layer][b];
      end
    end
  end

endmodule
