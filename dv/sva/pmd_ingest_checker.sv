// Ingest checker

module pmd_ingest_checker #(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned FAULT_DEPTH = 8,
    parameter bit DMA = 1'b1,
    localparam int unsigned HELD_W = $clog2(pmd_pkg::CTX + 1),
    localparam int unsigned FAULT_COUNT_W = $clog2(FAULT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Input streams
    input logic        ch_tvalid,
    input logic        ch_tready,
    input logic [63:0] ch_tdata,
    input logic        ch_tlast,
    input logic        ch_tuser,
    input logic        re_tvalid,
    input logic        re_tready,
    input logic [63:0] re_tdata,
    input logic        re_tlast,
    input logic        re_tuser,

    // QRD handshake and payload
    input logic                                   qrd_valid,
    input logic                                   qrd_ready,
    input logic        [      pmd_pkg::CTX_W-1:0] qrd_ctx,
    input logic        [   pmd_pkg::JOB_ID_W-1:0] qrd_job_id,
    input logic        [pmd_pkg::GROUP_IDX_W-1:0] qrd_group_index,
    input logic        [  pmd_pkg::SIGMA_E_W-1:0] qrd_sigma_e,
    input logic signed [       pmd_pkg::QR_W-1:0] qrd_h_re       [NR][NT_MAX],
    input logic signed [       pmd_pkg::QR_W-1:0] qrd_h_im       [NR][NT_MAX],

    // Contexts, RE buffer and fault queue
    input logic                       info_valid,
    input logic [         HELD_W-1:0] held,
    input logic                       ctx_free,
    input logic                       re_write,
    input logic [pmd_pkg::RE_BUF_W:0] write_pointer,
    input logic [pmd_pkg::RE_BUF_W:0] commit_pointer,
    input logic [pmd_pkg::RE_BUF_W:0] read_pointer,
    input logic [  FAULT_COUNT_W-1:0] fault_count,
    input logic [  FAULT_COUNT_W-1:0] fault_pushes,

    // Job interface
    input logic start_valid,
    input logic start_ready,
    input logic start_withdraw,
    input logic done_valid,
    input logic done_cut,

    // Abort flush
    input logic flush_busy,
    input logic ending,
    input logic ch_head_valid,
    input logic ch_pop,
    input logic re_head_valid,
    input logic re_pop,
    input logic reader_fault,

    // Group flag faults of the normalizer
    input logic       group_accept,
    input logic       allocate,
    input logic       group_malformed,
    input logic       flags_raised,
    input logic       raise_flags,
    input logic [1:0] input_sat_events
);

  import pmd_pkg::*;

  logic [          RE_BUF_W:0] occupancy;
  logic [                 2:0] input_sat_raised;
  logic [          RE_BUF_W:0] committed;
  logic [2*NR*NT_MAX*QR_W-1:0] qrd_h_flat;

  // Flatten the channel so that its history can be compared
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      for (int l = 0; l < NT_MAX; l++) begin
        qrd_h_flat[QR_W*(2*(r*NT_MAX+l))+:QR_W]   = qrd_h_re[r][l];
        qrd_h_flat[QR_W*(2*(r*NT_MAX+l)+1)+:QR_W] = qrd_h_im[r][l];
      end
    end
  end

  assign occupancy = write_pointer - read_pointer;

  // Count INPUT_SAT events of the group in the normalizer
  always_ff @(posedge clk) begin
    if (!rst_n || group_accept) begin
      input_sat_raised <= '0;
    end else if (input_sat_raised <= 3'd2) begin
      input_sat_raised <= input_sat_raised + 3'(input_sat_events);
    end
  end
  assign committed = commit_pointer - read_pointer;

  default clocking @(posedge clk);
  endclocking

  // Skip time 0, where random initial values can show a clock edge before reset is driven.
  // A look-back that can reach a reset edge takes rst_n as well. The values sampled there
  // are those from before the reset, and the disable does not cover the cycle after it.
  default disable iff (!rst_n || $time == 0);

  // No transfer is accepted in reset where the streams are the block's ports. In the
  // CPE they come from the DMA, and only the top-level ports are held in reset.
  if (!DMA) begin : g_port_reset
    a_ch_ready_in_reset :
    assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !ch_tready)
    else $error("ch_tready high in reset");

    a_re_ready_in_reset :
    assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !re_tready)
    else $error("re_tready high in reset");
  end

  // Sources hold a beat until it is taken
  a_ch_valid_held :
  assert property (ch_tvalid && !ch_tready |=> ch_tvalid && $stable(
      ch_tdata
  ) && $stable(
      ch_tlast
  ) && $stable(
      ch_tuser
  ))
  else $error("channel beat changed before it was taken");

  a_re_valid_held :
  assert property (re_tvalid && !re_tready |=> re_tvalid && $stable(
      re_tdata
  ) && $stable(
      re_tlast
  ) && $stable(
      re_tuser
  ))
  else $error("RE beat changed before it was taken");

  // Read errors are marked on a packet's last beat only
  a_ch_user_on_last :
  assert property (ch_tvalid && ch_tuser |-> ch_tlast)
  else $error("channel read error mark on a beat without tlast");

  a_re_user_on_last :
  assert property (re_tvalid && re_tuser |-> re_tlast)
  else $error("RE read error mark on a beat without tlast");

  // The QRD offer holds until taken
  a_qrd_valid_held :
  assert property (qrd_valid && !qrd_ready |=> qrd_valid)
  else $error("QRD valid dropped without a handshake");

  a_qrd_payload_held :
  assert property (qrd_valid && !qrd_ready |=> $stable(
      qrd_ctx
  ) && $stable(
      qrd_job_id
  ) && $stable(
      qrd_group_index
  ) && $stable(
      qrd_sigma_e
  ) && $stable(
      qrd_h_flat
  ))
  else $error("QRD payload changed while offered");

  // Context count
  a_held_bound :
  assert property (held <= HELD_W'(CTX))
  else $error("%0d contexts held", held);

  a_free_of_held :
  assert property (ctx_free |-> held != '0 || info_valid)
  else $error("context freed while none is held");

  // RE buffer
  a_re_buffer_bound :
  assert property (occupancy <= (RE_BUF_W + 1)'(RE_BUF_DEPTH))
  else $error("RE buffer holds %0d slots", occupancy);

  a_re_write_free_slot :
  assert property (re_write |-> occupancy < (RE_BUF_W + 1)'(RE_BUF_DEPTH))
  else $error("RE written into a slot not yet read");

  a_commit_behind_write :
  assert property (committed <= occupancy)
  else $error("commit pointer ahead of the write pointer");

  // Fault queue never overflows, so every fault is counted
  a_fault_queue_bound :
  assert property ((FAULT_COUNT_W + 1)'(fault_count) + (FAULT_COUNT_W + 1)'(fault_pushes) <=
                   (FAULT_COUNT_W + 1)'(FAULT_DEPTH))
  else $error("fault queue overflow, %0d held and %0d pushed", fault_count, fault_pushes);

  // Job handshake
  a_start_valid_held :
  assert property (start_valid && !start_ready |=> start_valid || start_withdraw)
  else $error("job start withdrawn without an abort");

  // Abort flush: every buffered beat is dropped without a fault, and the job ends after it.
  // Ingest without the DMA has no flush and ignores busy.
  if (DMA) begin : g_flush
    a_flush_drops_channel :
    assert property (ending && flush_busy && ch_head_valid |-> ch_pop)
    else $error("channel beat kept during the abort flush");

    a_flush_drops_re :
    assert property (ending && flush_busy && re_head_valid |-> re_pop)
    else $error("RE beat kept during the abort flush");

    a_cut_after_flush :
    assert property ($past(rst_n) && done_valid && done_cut |-> !$past(flush_busy))
    else $error("aborted job ended while the DMA was still flushing");
  end

  a_flush_silent :
  assert property (ending |-> !reader_fault)
  else $error("packet fault raised while an aborted job ends");

  // Flag faults, y overflow included, are raised by the time the group takes its context
  a_flags_before_context :
  assert property (allocate && !group_malformed |-> flags_raised || raise_flags)
  else $error("group took its context before its flag faults were raised");

  a_input_sat_twice :
  assert property (input_sat_raised <= 3'd2)
  else $error("a group raised INPUT_SAT more than twice");

  c_input_sat_twice :
  cover property (input_sat_events == 2'd2);
  c_flush :
  cover property (ending && flush_busy && re_head_valid);
  c_ch_stall :
  cover property (ch_tvalid && !ch_tready);
  c_contexts_full :
  cover property (held == HELD_W'(CTX));
  c_re_buffer_full :
  cover property (occupancy == (RE_BUF_W + 1)'(RE_BUF_DEPTH));
  c_qrd_wait :
  cover property (qrd_valid && !qrd_ready);
  c_done :
  cover property (done_valid);

endmodule
