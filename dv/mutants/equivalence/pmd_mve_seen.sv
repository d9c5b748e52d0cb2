// MVE result as the detectors sample it

module pmd_mve_seen
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned Y_W = 21,
    localparam int unsigned TAG_W = CTX_W + ROB_W + RE_COUNT_W + 8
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

    output logic [          TAG_W:0] out_seen,
    output logic [NT_MAX*KB_Z_W-1:0] out_x_re,
    output logic [NT_MAX*KB_Z_W-1:0] out_x_im
);

  logic             valid;
  logic [TAG_W-1:0] tag;

  pmd_mve_tb #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .Y_W   (Y_W)
  ) u_tb (
      .clk            (clk),
      .rst_n          (rst_n),
      .re_valid       (re_valid),
      .re_ctx         (re_ctx),
      .re_seq         (re_seq),
      .re_index       (re_index),
      .re_first       (re_first),
      .re_last        (re_last),
      .re_kbest       (re_kbest),
      .re_y_overflow  (re_y_overflow),
      .re_y_re        (re_y_re),
      .re_y_im        (re_y_im),
      .param_valid    (param_valid),
      .param_ctx      (param_ctx),
      .param_kbest    (param_kbest),
      .param_f_re     (param_f_re),
      .param_f_im     (param_f_im),
      .param_mve_shift(param_mve_shift),
      .out_valid      (valid),
      .out_ctx        (tag[TAG_W-1-:CTX_W]),
      .out_seq        (tag[RE_COUNT_W+8+:ROB_W]),
      .out_index      (tag[8+:RE_COUNT_W]),
      .out_first      (tag[7]),
      .out_last       (tag[6]),
      .out_kbest      (tag[5]),
      .out_y_overflow (tag[4:0]),
      .out_x_re       (out_x_re),
      .out_x_im       (out_x_im)
  );

  // Show the tag only with valid
  assign out_seen = {valid, valid ? tag : TAG_W'(0)};

endmodule
