// Matrix-vector engine test top

module pmd_mve_tb
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned Y_W = 21
) (
    input logic clk,
    input logic rst_n,

    input logic                  re_valid,
    input logic [     CTX_W-1:0] re_ctx,
    input logic [     ROB_W-1:0] re_seq,
    input logic [RE_COUNT_W-1:0] re_index,
    input logic                  re_first,
    input logic                  re_last,
    input logic                  re_kbest,
    input logic [           4:0] re_y_overflow,
    input logic [    NR*Y_W-1:0] re_y_re,
    input logic [    NR*Y_W-1:0] re_y_im,

    input logic                     param_valid,
    input logic [        CTX_W-1:0] param_ctx,
    input logic                     param_kbest,
    input logic [NT_MAX*NR*F_W-1:0] param_f_re,
    input logic [NT_MAX*NR*F_W-1:0] param_f_im,
    input logic [  MVE_SHIFT_W-1:0] param_mve_shift,

    output logic                     out_valid,
    output logic [        CTX_W-1:0] out_ctx,
    output logic [        ROB_W-1:0] out_seq,
    output logic [   RE_COUNT_W-1:0] out_index,
    output logic                     out_first,
    output logic                     out_last,
    output logic                     out_kbest,
    output logic [              4:0] out_y_overflow,
    output logic [NT_MAX*KB_Z_W-1:0] out_x_re,
    output logic [NT_MAX*KB_Z_W-1:0] out_x_im
);

  // Hold the unit in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checker would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  pmd_re_if #(
      .NR (NR),
      .Y_W(Y_W)
  ) re (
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

  pmd_vec_if #(
      .NT_MAX(NT_MAX)
  ) vec (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_mve #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .Y_W   (Y_W)
  ) dut (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .re   (re.sink),
      .param(param.sink),
      .out  (vec.source)
  );

  // Drive the RE issue side
  assign re.valid = re_valid;
  assign re.tag = '{
          layers: 4'd0,
          modulation: MOD_QPSK,
          ctx: re_ctx,
          seq: re_seq,
          re_index: re_index,
          first: re_first,
          last: re_last,
          kbest: re_kbest,
          y_overflow: re_y_overflow
      };

  always_comb begin
    for (int antenna = 0; antenna < NR; antenna++) begin
      re.y_re[antenna] = re_y_re[antenna*Y_W+:Y_W];
      re.y_im[antenna] = re_y_im[antenna*Y_W+:Y_W];
    end
  end

  // Drive the broadcast, with the fields the engine does not use at zero
  assign param.valid          = param_valid;
  assign param.store          = {PARAM_UNITS{param_valid}};
  assign param.ctx            = param_ctx;
  assign param.kbest          = param_kbest;
  assign param.mve_shift      = param_mve_shift;
  assign param.rank_deficient = 1'b0;
  assign param.recip_sat      = 1'b0;
  assign param.ped_shift      = '0;
  assign param.axis_label     = '0;
  assign param.bit_map        = '0;

  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      for (int antenna = 0; antenna < NR; antenna++) begin
        param.f_re[row][antenna] = param_f_re[(row*NR+antenna)*F_W+:F_W];
        param.f_im[row][antenna] = param_f_im[(row*NR+antenna)*F_W+:F_W];
      end
      for (int column = 0; column < NT_MAX; column++) begin
        param.kb_r_re[row][column] = '0;
        param.kb_r_im[row][column] = '0;
      end
      param.perm[row]        = '0;
      param.beta[row]        = '0;
      param.scale[row]       = '0;
      param.scale_shift[row] = '0;
    end
  end

  // Flatten the result
  assign out_valid      = vec.valid;
  assign out_ctx        = vec.tag.ctx;
  assign out_seq        = vec.tag.seq;
  assign out_index      = vec.tag.re_index;
  assign out_first      = vec.tag.first;
  assign out_last       = vec.tag.last;
  assign out_kbest      = vec.tag.kbest;
  assign out_y_overflow = vec.tag.y_overflow;

  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      out_x_re[row*KB_Z_W+:KB_Z_W] = vec.x_re[row];
      out_x_im[row*KB_Z_W+:KB_Z_W] = vec.x_im[row];
    end
  end

endmodule
