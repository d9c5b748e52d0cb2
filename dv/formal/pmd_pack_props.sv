// Packer context release formal harness

module pmd_pack_props
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX  = NT_MAX_HS,
    parameter  bit          DMA     = 1'b0,
    localparam int unsigned LLRS    = NT_MAX * Q_MAX,
    localparam int unsigned LAYER_W = (NT_MAX > 1) ? $clog2(NT_MAX) : 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic    [               1:0]                llr_valid,
    input re_tag_t [               1:0]                llr_tag,
    input logic    [               1:0][LLRS*LI_W-1:0] llr_values,
    input logic    [               1:0][     LLRS-1:0] llr_missing,
    input logic                                        info_valid,
    input logic    [         CTX_W-1:0]                info_ctx,
    input logic    [        SLOT_W-1:0]                info_slot,
    input logic    [      JOB_ID_W-1:0]                info_job_id,
    input logic    [   GROUP_IDX_W-1:0]                info_group_index,
    input logic                                        info_job_last,
    input logic                                        info_malformed,
    input logic                                        info_bus_error,
    input logic    [               3:0]                info_layers,
    input logic    [               1:0]                info_modulation,
    input logic    [           K_W-1:0]                info_k,
    input logic    [        GAIN_W-1:0]                info_gain,
    input logic    [        CLIP_W-1:0]                info_clip,
    input logic    [    RE_COUNT_W-1:0]                info_re_count,
    input logic    [         EXP_W-1:0]                info_exponent,
    input logic    [      IN_SAT_W-1:0]                info_input_sat_count,
    input logic                                        info_sigma_zero,
    input logic                                        info_input_sat,
    input logic    [        NT_MAX-1:0]                info_zero_layer,
    input logic                                        param_valid,
    input logic    [         CTX_W-1:0]                param_ctx,
    input logic                                        param_kbest,
    input logic                                        param_rank_deficient,
    input logic                                        param_recip_sat,
    input logic    [NT_MAX*LAYER_W-1:0]                param_perm,
    input logic                                        llr_tready,
    input logic    [         SLOTS-1:0]                job_aborted,
    input logic                                        issue_end_valid,
    input logic    [         CTX_W-1:0]                issue_end_ctx,
    input logic    [    RE_COUNT_W-1:0]                issue_end_count
);

  logic first_cycle;

  pmd_llr_if #(
      .NT_MAX(NT_MAX)
  ) u_lmmse (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_llr_if #(
      .NT_MAX(NT_MAX)
  ) u_kbest (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) u_info (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_grp_param_if #(
      .NT_MAX(NT_MAX),
      .NR    (NR_HS)
  ) u_param (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(LLR_USER_W)
  ) u_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_status_if u_status (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_release_if u_release (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_abort_if u_abort (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Free stimulus. Filter and K-best fields of the parameters are not read by the packer.
  assign u_lmmse.valid = llr_valid[0];
  assign u_lmmse.tag   = llr_tag[0];
  assign u_kbest.valid = llr_valid[1];
  assign u_kbest.tag   = llr_tag[1];
  for (genvar layer = 0; layer < NT_MAX; layer++) begin : g_layer
    for (genvar bit_index = 0; bit_index < Q_MAX; bit_index++) begin : g_bit
      localparam int unsigned INDEX = layer * Q_MAX + bit_index;
      assign u_lmmse.llr[layer][bit_index] = llr_values[0][INDEX*LI_W+:LI_W];
      assign u_kbest.llr[layer][bit_index] = llr_values[1][INDEX*LI_W+:LI_W];
      assign u_lmmse.missing[layer][bit_index] = llr_missing[0][INDEX];
      assign u_kbest.missing[layer][bit_index] = llr_missing[1][INDEX];
    end
    assign u_param.perm[layer] = param_perm[layer*LAYER_W+:LAYER_W];
  end

  assign u_info.valid            = info_valid;
  assign u_info.ctx              = info_ctx;
  assign u_info.slot             = info_slot;
  assign u_info.job_id           = info_job_id;
  assign u_info.group_index      = info_group_index;
  assign u_info.job_last         = info_job_last;
  assign u_info.malformed        = info_malformed;
  assign u_info.bus_error        = info_bus_error;
  assign u_info.layers           = info_layers;
  assign u_info.modulation       = mod_e'(info_modulation);
  assign u_info.k                = info_k;
  assign u_info.gain             = info_gain;
  assign u_info.clip             = info_clip;
  assign u_info.re_count         = info_re_count;
  assign u_info.exponent         = info_exponent;
  assign u_info.input_sat_count  = info_input_sat_count;
  assign u_info.sigma_zero       = info_sigma_zero;
  assign u_info.input_sat        = info_input_sat;
  assign u_info.zero_layer       = info_zero_layer;

  assign u_param.valid           = param_valid;
  assign u_param.ctx             = param_ctx;
  assign u_param.kbest           = param_kbest;
  assign u_param.rank_deficient  = param_rank_deficient;
  assign u_param.recip_sat       = param_recip_sat;

  assign u_llr.tready            = llr_tready;

  assign u_abort.job_aborted     = job_aborted;
  assign u_abort.issue_end_valid = issue_end_valid;
  assign u_abort.issue_end_ctx   = issue_end_ctx;
  assign u_abort.issue_end_count = issue_end_count;

  pmd_pack #(
      .NT_MAX(NT_MAX),
      .DMA   (DMA)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .lmmse      (u_lmmse.sink),
      .kbest      (u_kbest.sink),
      .info       (u_info.sink),
      .param      (u_param.sink),
      .llr        (u_llr.source),
      .status     (u_status.source),
      .release_bus(u_release.source),
      .abort_bus  (u_abort.pack)
  );

  // Check the contexts at the packer's ports, as pmd_pack_context_bind.sv does in simulation
  pmd_context_checker u_context_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .info_valid(u_info.valid),
      .info_ctx  (u_info.ctx),
      .ctx_free  (u_release.ctx_free)
  );

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Allocate contexts in order and only free ones, as the allocator proof shows.
  // The checker asserts the same rule on the packer in every simulation.
  logic allocation_legal;

  assign allocation_legal = !u_info.valid ||
      u_info.ctx == u_context_checker.next_expected &&
      !u_context_checker.owned[u_info.ctx];

  r_allocation_legal :
  assume property (@(posedge clk) !rst_n || allocation_legal);

  // Tie the contexts held to the drain's walk. The contexts from the one whose
  // status beat leaves next up to the group being drained are held, one status
  // beat is queued for each context passed, and the checker's oldest context is
  // the next to be freed.
  logic lemma_ok;

  always_comb begin
    logic [      1:0] queued_status;
    logic [CTX_W-1:0] offset;
    logic [CTX_W-1:0] held_first;
    logic [  CTX_W:0] held_count;
    logic             freeing;
    queued_status = '0;
    for (int k = 0; k < 2; k++) begin
      if (k < 32'(u_pack.u_drain.fifo_count)) begin
        queued_status += 2'(u_pack.u_drain.fifo[u_pack.u_drain.fifo_read_ptr^1'(k)].status);
      end
    end
    held_first = u_context_checker.oldest;
    held_count = u_context_checker.count;
    freeing = u_release.ctx_free;
    lemma_ok = u_context_checker.reset_seen;
    lemma_ok &= 32'(u_pack.u_drain.fifo_count) <= 2;
    lemma_ok &= u_pack.u_drain.fifo_write_ptr ==
        (u_pack.u_drain.fifo_read_ptr ^ u_pack.u_drain.fifo_count[0]);
    lemma_ok &= CTX_W'(u_pack.u_drain.drain_ctx - u_pack.u_drain.free_ctx) == CTX_W'(queued_status);
    lemma_ok &= u_pack.u_drain.free_ctx == held_first + CTX_W'(freeing);
    lemma_ok &= !freeing || held_count != '0;
    lemma_ok &= 32'(held_count) <= CTX;
    for (int context_index = 0; context_index < CTX; context_index++) begin
      offset = CTX_W'(context_index) - u_pack.u_drain.free_ctx;
      lemma_ok &= u_context_checker.owned[context_index] ==
          (CTX_W'(CTX_W'(context_index) - held_first) < CTX_W'(held_count) || held_count == (CTX_W + 1)'(CTX));
      lemma_ok &= u_pack.ctx_held[context_index] ==
          (u_context_checker.owned[context_index] &&
           !(freeing && CTX_W'(context_index) == held_first));
      if (32'(offset) < 32'(queued_status) + 32'(u_pack.u_drain.group_active)) begin
        lemma_ok &= u_pack.ctx_held[context_index];
      end
    end
  end

  a_lemma :
  assert property (@(posedge clk) !rst_n || lemma_ok);

  // Reach a freed context, an aborted group's release and a reset with contexts held
  logic reset_with_contexts;

  initial reset_with_contexts = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n && !first_cycle && u_context_checker.count != '0) begin
      reset_with_contexts <= 1'b1;
    end
  end

  c_context_freed :
  cover property (@(posedge clk) rst_n && u_release.ctx_free);

  c_aborted_context_freed :
  cover property (@(posedge clk) rst_n && u_pack.u_drain.free_now &&
                  u_pack.u_drain.sent_code == GRP_ABORTED);

  c_context_after_reset :
  cover property (@(posedge clk) rst_n && reset_with_contexts && u_release.ctx_free);

endmodule
