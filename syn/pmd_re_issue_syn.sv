// RE issue synthesis wrapper

module pmd_re_issue_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_HS,
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned Y_W = Y_W_HS,
    parameter int unsigned RE_INTERVAL = RE_INTERVAL_HS,
    localparam int unsigned LANE_W = (NR / 2 > 1) ? $clog2(NR / 2) : 1
) (
    input logic clk,
    input logic rst_n,

    // RE buffer writes from ingest
    input  logic                rebuf_write_enable,
    input  logic [RE_BUF_W-1:0] rebuf_write_address,
    input  logic [  LANE_W-1:0] rebuf_write_lane,
    input  logic [  AXIS_W-1:0] rebuf_write_data,
    output logic [  RE_BUF_W:0] rebuf_read_pointer,

    // Group information
    input logic                  info_valid,
    input logic [     CTX_W-1:0] info_ctx,
    input logic [    SLOT_W-1:0] info_slot,
    input logic                  info_malformed,
    input logic [           1:0] info_modulation,
    input logic [       K_W-1:0] info_k,
    input logic [RE_COUNT_W-1:0] info_re_count,
    input logic [     EXP_W-1:0] info_exponent,

    // Group parameters
    input logic             param_valid,
    input logic [CTX_W-1:0] param_ctx,
    input logic             param_kbest,

    // Releases and aborts
    input  logic                  release_rob_free,
    input  logic [     SLOTS-1:0] abort_job_aborted,
    output logic                  abort_issue_end_valid,
    output logic [     CTX_W-1:0] abort_issue_end_ctx,
    output logic [RE_COUNT_W-1:0] abort_issue_end_count,

    // Scaled REs to the matrix-vector engine
    output logic                       re_valid,
    output logic [$bits(re_tag_t)-1:0] re_tag,
    output logic [         NR*Y_W-1:0] re_y_re,
    output logic [         NR*Y_W-1:0] re_y_im
);

  pmd_rebuf_if #(
      .NR(NR)
  ) rebuf (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_grp_param_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) param (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_release_if release_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_abort_if abort_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_re_if #(
      .NR (NR),
      .Y_W(Y_W)
  ) re (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Map the RE buffer
  assign rebuf.write_enable    = rebuf_write_enable;
  assign rebuf.write_address   = rebuf_write_address;
  assign rebuf.write_lane      = rebuf_write_lane;
  assign rebuf.write_data      = rebuf_write_data;
  assign rebuf.commit_pointer  = '0;
  assign rebuf_read_pointer    = rebuf.read_pointer;

  // Map the group information and parameters
  assign info.valid            = info_valid;
  assign info.ctx              = info_ctx;
  assign info.slot             = info_slot;
  assign info.malformed        = info_malformed;
  assign info.modulation       = mod_e'(info_modulation);
  assign info.k                = info_k;
  assign info.re_count         = info_re_count;
  assign info.exponent         = info_exponent;
  assign param.valid           = param_valid;
  assign param.store           = {PARAM_UNITS{param_valid}};
  assign param.ctx             = param_ctx;
  assign param.kbest           = param_kbest;

  // Map releases and aborts
  assign release_bus.rob_free  = release_rob_free;
  assign abort_bus.job_aborted = abort_job_aborted;
  assign abort_issue_end_valid = abort_bus.issue_end_valid;
  assign abort_issue_end_ctx   = abort_bus.issue_end_ctx;
  assign abort_issue_end_count = abort_bus.issue_end_count;

  // Map the RE output
  assign re_valid              = re.valid;
  assign re_tag                = re.tag;

  always_comb begin
    for (int r = 0; r < NR; r++) begin
      re_y_re[r*Y_W+:Y_W] = re.y_re[r];
      re_y_im[r*Y_W+:Y_W] = re.y_im[r];
    end
  end

  pmd_re_issue #(
      .NR         (NR),
      .NT_MAX     (NT_MAX),
      .Y_W        (Y_W),
      .RE_INTERVAL(RE_INTERVAL)
  ) u_re_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .rebuf      (rebuf),
      .info       (info),
      .param      (param),
      .release_bus(release_bus),
      .abort_bus  (abort_bus),
      .re         (re)
  );

endmodule
