// K-best search and list LLR test top

module pmd_kbest_tb
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned RE_INTERVAL = 4,
    localparam int unsigned DEPTH = 2 * NT_MAX,
    localparam int unsigned LANES = K_FAST_MAX / RE_INTERVAL,
    localparam int unsigned LAYER_W = $clog2(NT_MAX),
    localparam int unsigned LEVEL_W = $clog2(PAM_MAX),
    localparam int unsigned LINKS = DEPTH + 1
) (
    input logic clk,
    input logic rst_n,
    input logic group_take,
    input logic clk_force,

    input logic                       in_valid,
    input logic [$bits(re_tag_t)-1:0] in_tag,
    input logic [  NT_MAX*KB_Z_W-1:0] in_x_re,
    input logic [  NT_MAX*KB_Z_W-1:0] in_x_im,

    input logic              info_valid,
    input logic [ CTX_W-1:0] info_ctx,
    input logic [   K_W-1:0] info_k,
    input logic [NT_MAX-1:0] info_zero_layer,

    input logic                            param_valid,
    input logic [               CTX_W-1:0] param_ctx,
    input logic [NT_MAX*NT_MAX*KB_R_W-1:0] param_kb_r_re,
    input logic [NT_MAX*NT_MAX*KB_R_W-1:0] param_kb_r_im,
    input logic [         PED_SHIFT_W-1:0] param_ped_shift,
    input logic [      NT_MAX*LAYER_W-1:0] param_perm,
    input logic [           RECIP_Z_W-1:0] param_scale,
    input logic [       SCALE_SHIFT_W-1:0] param_scale_shift,
    input logic [           PAM_MAX*4-1:0] param_axis_label,
    input logic [             Q_MAX*4-1:0] param_bit_map,

    output logic                         out_valid,
    output logic [  $bits(re_tag_t)-1:0] out_tag,
    output logic [NT_MAX*Q_MAX*LI_W-1:0] out_llr,
    output logic [     NT_MAX*Q_MAX-1:0] out_missing,

    output logic gated_clk,
    output logic kbest_busy,
    output logic list_busy,

    output logic [              LINKS*LANES-1:0] link_start,
    output logic [              LINKS*LANES-1:0] link_last,
    output logic [              LINKS*LANES-1:0] link_valid,
    output logic [        LINKS*LANES*PED_W-1:0] link_ped,
    output logic [LINKS*LANES*DEPTH*LEVEL_W-1:0] link_path,
    output logic [                    LINKS-1:0] link_hdr_valid,
    output logic [              LINKS*ROB_W-1:0] link_seq,
    output logic [                    LINKS-1:0] link_slow,
    output logic [                LINKS*K_W-1:0] link_parents
);

  // Hold the units in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checkers would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  localparam int unsigned COUNT_W = 8;

  logic                  enable;
  logic                  hold;
  logic                  final_slot;
  logic    [COUNT_W-1:0] tree_count;
  logic    [COUNT_W-1:0] list_count;
  re_tag_t               issue_tag;

  pmd_vec_if #(
      .NT_MAX(NT_MAX)
  ) vec (
      .clk  (gated_clk),
      .rst_n(unit_rst_n)
  );

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) kbest_info (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_grp_param_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) param (
      .clk  (gated_clk),
      .rst_n(unit_rst_n)
  );

  pmd_kbest_list_if #(
      .NT_MAX(NT_MAX),
      .LANES (LANES)
  ) final_list (
      .clk  (gated_clk),
      .rst_n(unit_rst_n)
  );

  pmd_llr_if #(
      .NT_MAX(NT_MAX)
  ) detector (
      .clk  (gated_clk),
      .rst_n(unit_rst_n)
  );

  // Register the RE vector once on the free clock, as the MVE does after the RE issue
  assign issue_tag = re_tag_t'(in_tag);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      vec.valid <= 1'b0;
    end else begin
      vec.valid <= in_valid;
    end
    vec.tag <= issue_tag;
    for (int layer = 0; layer < NT_MAX; layer++) begin
      vec.x_re[layer] <= in_x_re[layer*KB_Z_W+:KB_Z_W];
      vec.x_im[layer] <= in_x_im[layer*KB_Z_W+:KB_Z_W];
    end
  end

  // Drive the group information broadcast
  assign info.valid           = info_valid;
  assign info.ctx             = info_ctx;
  assign info.slot            = '0;
  assign info.job_id          = '0;
  assign info.group_index     = '0;
  assign info.job_last        = 1'b0;
  assign info.malformed       = 1'b0;
  assign info.layers          = '0;
  assign info.modulation      = MOD_QPSK;
  assign info.k               = info_k;
  assign info.gain            = '0;
  assign info.clip            = '0;
  assign info.re_count        = '0;
  assign info.exponent        = '0;
  assign info.input_sat_count = '0;
  assign info.sigma_zero      = 1'b0;
  assign info.input_sat       = 1'b0;
  assign info.zero_layer      = info_zero_layer;

  // Drive the group parameter broadcast
  assign param.valid          = param_valid;
  assign param.store          = {PARAM_UNITS{param_valid}};
  assign param.ctx            = param_ctx;
  assign param.kbest          = 1'b1;
  assign param.rank_deficient = 1'b0;
  assign param.recip_sat      = 1'b0;
  assign param.mve_shift      = '0;
  assign param.ped_shift      = param_ped_shift;
  assign param.axis_label     = param_axis_label;
  assign param.bit_map        = param_bit_map;

  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      param.perm[row]        = param_perm[row*LAYER_W+:LAYER_W];
      param.beta[row]        = '0;
      param.scale[row]       = param_scale;
      param.scale_shift[row] = param_scale_shift;
      for (int column = 0; column < NR; column++) begin
        param.f_re[row][column] = '0;
        param.f_im[row][column] = '0;
      end
      for (int column = 0; column < NT_MAX; column++) begin
        param.kb_r_re[row][column] = param_kb_r_re[(row*NT_MAX+column)*KB_R_W+:KB_R_W];
        param.kb_r_im[row][column] = param_kb_r_im[(row*NT_MAX+column)*KB_R_W+:KB_R_W];
      end
    end
  end

  // Gate the K-best clock
  pmd_kbest_gate u_gate (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .re_issue    (in_valid && issue_tag.kbest),
      .llr_valid   (detector.valid),
      .group_take  (group_take),
      .group_param (param_valid),
      .info        (info),
      .info_retimed(kbest_info),
      .enable      (enable)
  );

  assign hold = clk_force || !unit_rst_n;

  pmd_clock_gate u_clock_gate (
      .clk         (clk),
      .enable      (enable),
      .force_enable(hold),
      .gated_clk   (gated_clk)
  );

  pmd_kbest #(
      .NT_MAX     (NT_MAX),
      .RE_INTERVAL(RE_INTERVAL)
  ) u_kbest (
      .clk  (gated_clk),
      .rst_n(unit_rst_n),
      .in   (vec),
      .param(param),
      .info (kbest_info),
      .out  (final_list)
  );

  pmd_list_llr #(
      .NT_MAX     (NT_MAX),
      .RE_INTERVAL(RE_INTERVAL)
  ) u_list_llr (
      .clk  (gated_clk),
      .rst_n(unit_rst_n),
      .in   (final_list),
      .param(param),
      .out  (detector)
  );

  // Count REs inside the tree and inside the list LLR unit, for the bench's issue rules
  always_comb begin
    final_slot = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      final_slot |= final_list.last[lane];
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!unit_rst_n) begin
      tree_count <= '0;
      list_count <= '0;
    end else begin
      tree_count <= tree_count + COUNT_W'(vec.valid && vec.tag.kbest) - COUNT_W'(final_slot);
      list_count <= list_count + COUNT_W'(final_list.hdr_valid) - COUNT_W'(detector.valid);
    end
  end

  assign kbest_busy = tree_count != '0;
  assign list_busy = list_count != '0;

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

  // Expose every level's survivors
  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      link_hdr_valid[link]        = u_kbest.link_hdr_valid[link];
      link_seq[link*ROB_W+:ROB_W] = u_kbest.link_tag[link].seq;
      link_slow[link]             = u_kbest.link_slow[link];
      link_parents[link*K_W+:K_W] = u_kbest.link_parents[link];
      for (int lane = 0; lane < LANES; lane++) begin
        link_start[link*LANES+lane]                               = u_kbest.link_start[link][lane];
        link_last[link*LANES+lane]                                = u_kbest.link_last[link][lane];
        link_valid[link*LANES+lane]                               = u_kbest.link_valid[link][lane];
        link_ped[(link*LANES+lane)*PED_W+:PED_W]                  = u_kbest.link_ped[link][lane];
        link_path[(link*LANES+lane)*DEPTH*LEVEL_W+:DEPTH*LEVEL_W] = u_kbest.link_path[link][lane];
      end
    end
  end

endmodule
