// Context allocator formal harness

module pmd_normalize_props
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_HS,
    parameter int unsigned NT_MAX = NT_MAX_HS,
    localparam int unsigned CH_BEATS = NR * NT_MAX / 2,
    localparam int unsigned CH_BEAT_W = $clog2(CH_BEATS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    capture_enable,
    input logic  [  CH_BEAT_W-1:0] capture_beat,
    input logic  [     AXIS_W-1:0] capture_data,
    input logic                    record_valid,
    input logic                    record_malformed,
    input logic                    record_bus_error,
    input desc_t                   record_desc,
    input logic  [     SLOT_W-1:0] record_slot,
    input logic  [GROUP_IDX_W-1:0] record_group_index,
    input logic                    record_job_last,
    input logic  [       IQ_W-1:0] record_magnitude,
    input logic  [     NT_MAX-1:0] record_zero_layer,
    input logic  [   IN_SAT_W-1:0] record_sat_count,
    input logic  [       IQ_W-2:0] record_y_magnitude,
    input logic                    ctx_free,
    input logic                    fault_room,
    input logic                    qrd_ready
);

  logic first_cycle;
  logic bank_busy;
  logic record_ready;

  fault_event_t fault_sigma_zero;
  fault_event_t fault_zero_layer;
  fault_event_t fault_input_sat;
  fault_event_t fault_y_overflow;

  pmd_qrd_in_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_qrd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) u_info (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign u_qrd.ready = qrd_ready;

  pmd_normalize #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_normalize (
      .clk               (clk),
      .rst_n             (rst_n),
      .capture_enable    (capture_enable),
      .capture_beat      (capture_beat),
      .capture_data      (capture_data),
      .bank_busy         (bank_busy),
      .record_valid      (record_valid),
      .record_ready      (record_ready),
      .record_malformed  (record_malformed),
      .record_bus_error  (record_bus_error),
      .record_desc       (record_desc),
      .record_slot       (record_slot),
      .record_group_index(record_group_index),
      .record_job_last   (record_job_last),
      .record_magnitude  (record_magnitude),
      .record_zero_layer (record_zero_layer),
      .record_sat_count  (record_sat_count),
      .record_y_magnitude(record_y_magnitude),
      .ctx_free          (ctx_free),
      .fault_room        (fault_room),
      .fault_sigma_zero  (fault_sigma_zero),
      .fault_zero_layer  (fault_zero_layer),
      .fault_input_sat   (fault_input_sat),
      .fault_y_overflow  (fault_y_overflow),
      .qrd               (u_qrd.source),
      .info              (u_info.source)
  );

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Free only a context that is held, as the packer does. Simulation asserts
  // the same rule in the checker, which sees the packer's frees.
  r_release_held :
  assume property (@(posedge clk) !rst_n || !ctx_free || u_normalize.u_context_checker.count != '0);

  // Tie the allocator's count and next context to the checker's contexts
  logic lemma_ok;

  always_comb begin
    logic [CTX_W:0] in_flight;
    in_flight = (CTX_W + 1)'(u_info.valid);
    lemma_ok  = u_normalize.u_context_checker.reset_seen;
    lemma_ok &= 32'(u_normalize.held) == 32'(u_normalize.u_context_checker.count) + 32'(in_flight);
    lemma_ok &= u_normalize.next_ctx == CTX_W'(u_normalize.u_context_checker.next_expected +
        CTX_W'(in_flight));
    if (u_info.valid) begin
      lemma_ok &= u_info.ctx == u_normalize.u_context_checker.next_expected;
    end
    for (int context_index = 0; context_index < CTX; context_index++) begin
      lemma_ok &= u_normalize.u_context_checker.owned[context_index] ==
          (CTX_W'(CTX_W'(context_index) - u_normalize.u_context_checker.oldest) <
           CTX_W'(u_normalize.u_context_checker.count) ||
           u_normalize.u_context_checker.count == (CTX_W + 1)'(CTX));
    end
  end

  a_lemma :
  assert property (@(posedge clk) !rst_n || lemma_ok);

  // Reach every context held, a malformed group and a reset with contexts held
  logic reset_with_contexts;

  initial reset_with_contexts = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n && !first_cycle && u_normalize.u_context_checker.count != '0) begin
      reset_with_contexts <= 1'b1;
    end
  end

  c_malformed_context :
  cover property (@(posedge clk) rst_n && u_info.valid && u_info.malformed);

  c_context_after_reset :
  cover property (@(posedge clk) rst_n && reset_with_contexts && u_info.valid);

  logic unused_outputs;
  assign unused_outputs = ^{bank_busy, record_ready, fault_sigma_zero, fault_zero_layer,
                            fault_input_sat, fault_y_overflow};

endmodule
