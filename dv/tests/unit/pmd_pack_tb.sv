// Output packer test top

module pmd_pack_tb
  import pmd_pkg::*;
#(
    parameter  int unsigned NR      = 4,
    parameter  int unsigned NT_MAX  = 4,
    parameter  bit          DMA     = 1'b1,
    localparam int unsigned LAYER_W = (NT_MAX > 1) ? $clog2(NT_MAX) : 1,
    localparam int unsigned LLRS    = NT_MAX * Q_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic                       lmmse_valid,
    input logic [$bits(re_tag_t)-1:0] lmmse_tag,
    input logic [      LLRS*LI_W-1:0] lmmse_llr,
    input logic [           LLRS-1:0] lmmse_missing,

    input logic                       kbest_valid,
    input logic [$bits(re_tag_t)-1:0] kbest_tag,
    input logic [      LLRS*LI_W-1:0] kbest_llr,
    input logic [           LLRS-1:0] kbest_missing,

    input logic                   info_valid,
    input logic [      CTX_W-1:0] info_ctx,
    input logic [     SLOT_W-1:0] info_slot,
    input logic [   JOB_ID_W-1:0] info_job_id,
    input logic [GROUP_IDX_W-1:0] info_group_index,
    input logic                   info_job_last,
    input logic                   info_malformed,
    input logic                   info_bus_error,
    input logic [            3:0] info_layers,
    input logic [            1:0] info_modulation,
    input logic [     GAIN_W-1:0] info_gain,
    input logic [     CLIP_W-1:0] info_clip,
    input logic [ RE_COUNT_W-1:0] info_re_count,
    input logic [      EXP_W-1:0] info_exponent,
    input logic [   IN_SAT_W-1:0] info_input_sat_count,
    input logic                   info_sigma_zero,
    input logic                   info_input_sat,
    input logic [     NT_MAX-1:0] info_zero_layer,

    input logic                      param_valid,
    input logic [         CTX_W-1:0] param_ctx,
    input logic                      param_kbest,
    input logic                      param_rank_deficient,
    input logic                      param_recip_sat,
    input logic [NT_MAX*LAYER_W-1:0] param_perm,

    output logic                   llr_tvalid,
    input  logic                   llr_tready,
    output logic [     AXIS_W-1:0] llr_tdata,
    output logic                   llr_tlast,
    output logic                   llr_tuser,
    output logic [     SLOT_W-1:0] llr_slot,
    output logic [GROUP_IDX_W-1:0] llr_group_index,

    output logic                  status_valid,
    output logic [    SLOT_W-1:0] status_slot,
    output logic [           3:0] status_code,
    output logic                  status_job_last,
    output logic                  status_kbest,
    output logic [RE_COUNT_W-1:0] status_re_count,
    output logic [     SLOTS-1:0] status_pending,

    output logic ctx_free,
    output logic rob_free
);

  // Hold the packer in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checker would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  pmd_llr_if #(
      .NT_MAX(NT_MAX)
  ) lmmse (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_llr_if #(
      .NT_MAX(NT_MAX)
  ) kbest (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info (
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

  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(LLR_USER_W)
  ) stream (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_status_if status (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  pmd_release_if release_bus (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  // Unpack both detector interfaces
  assign lmmse.valid = lmmse_valid;
  assign lmmse.tag   = re_tag_t'(lmmse_tag);
  assign kbest.valid = kbest_valid;
  assign kbest.tag   = re_tag_t'(kbest_tag);

  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      for (int b = 0; b < Q_MAX; b++) begin
        lmmse.llr[layer][b]     = lmmse_llr[(layer*Q_MAX+b)*LI_W+:LI_W];
        lmmse.missing[layer][b] = lmmse_missing[layer*Q_MAX+b];
        kbest.llr[layer][b]     = kbest_llr[(layer*Q_MAX+b)*LI_W+:LI_W];
        kbest.missing[layer][b] = kbest_missing[layer*Q_MAX+b];
      end
    end
  end

  // Drive the group information broadcast
  assign info.valid           = info_valid;
  assign info.ctx             = info_ctx;
  assign info.slot            = info_slot;
  assign info.job_id          = info_job_id;
  assign info.group_index     = info_group_index;
  assign info.job_last        = info_job_last;
  assign info.malformed       = info_malformed;
  assign info.bus_error       = info_bus_error;
  assign info.layers          = info_layers;
  assign info.modulation      = mod_e'(info_modulation);
  assign info.k               = '0;
  assign info.gain            = info_gain;
  assign info.clip            = info_clip;
  assign info.re_count        = info_re_count;
  assign info.exponent        = info_exponent;
  assign info.input_sat_count = info_input_sat_count;
  assign info.sigma_zero      = info_sigma_zero;
  assign info.input_sat       = info_input_sat;
  assign info.zero_layer      = info_zero_layer;

  // Drive the group parameter broadcast
  assign param.valid          = param_valid;
  assign param.store          = {PARAM_UNITS{param_valid}};
  assign param.ctx            = param_ctx;
  assign param.kbest          = param_kbest;
  assign param.rank_deficient = param_rank_deficient;
  assign param.recip_sat      = param_recip_sat;
  assign param.mve_shift      = '0;
  assign param.ped_shift      = '0;
  assign param.axis_label     = '0;
  assign param.bit_map        = '0;

  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      param.perm[row]        = param_perm[row*LAYER_W+:LAYER_W];
      param.beta[row]        = '0;
      param.scale[row]       = '0;
      param.scale_shift[row] = '0;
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

  // No job is aborted on this bench
  pmd_abort_if abort_bus (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  assign abort_bus.job_aborted     = '0;
  assign abort_bus.issue_end_valid = 1'b0;
  assign abort_bus.issue_end_ctx   = '0;
  assign abort_bus.issue_end_count = '0;

  pmd_pack #(
      .NT_MAX(NT_MAX),
      .DMA   (DMA)
  ) u_pack (
      .clk        (clk),
      .rst_n      (unit_rst_n),
      .lmmse      (lmmse),
      .kbest      (kbest),
      .info       (info),
      .param      (param),
      .llr        (stream),
      .status     (status),
      .release_bus(release_bus),
      .abort_bus  (abort_bus)
  );

  // Flatten the outputs
  llr_user_t stream_user;

  assign llr_tvalid      = stream.tvalid;
  assign stream.tready   = llr_tready;
  assign llr_tdata       = stream.tdata;
  assign llr_tlast       = stream.tlast;
  assign stream_user     = llr_user_t'(stream.tuser);
  assign llr_tuser       = stream_user.status;
  assign llr_slot        = stream_user.slot;
  assign llr_group_index = stream_user.group_index;
  assign status_valid    = status.valid;
  assign status_slot     = status.slot;
  assign status_code     = status.code;
  assign status_job_last = status.job_last;
  assign status_kbest    = status.kbest;
  assign status_re_count = status.re_count;
  assign status_pending  = status.pending;
  assign ctx_free        = release_bus.ctx_free;
  assign rob_free        = release_bus.rob_free;

endmodule
