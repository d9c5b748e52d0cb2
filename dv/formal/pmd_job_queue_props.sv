// Job queue formal harness

module pmd_job_queue_props
  import pmd_pkg::*;
#(
    parameter bit CPE = 1'b0,
    parameter bit DMA = 1'b0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  submit_valid,
    input logic [DESC_WORDS-1:0][APB_DATA_W-1:0] submit_image,
    input logic                                  abort_valid,
    input logic [  JOB_ID_W-1:0]                 abort_id,
    input logic                                  completion_pop,
    input logic                                  start_ready,
    input logic                                  done_valid,
    input logic [    SLOT_W-1:0]                 done_slot,
    input logic                                  done_cut,
    input logic [     SLOTS-1:0]                 slot_busy,
    input logic                                  last_offered,
    input logic [    SLOT_W-1:0]                 last_offered_slot,
    input logic                                  status_valid,
    input logic [    SLOT_W-1:0]                 status_slot,
    input logic [           3:0]                 status_code,
    input logic                                  status_job_last,
    input logic                                  status_kbest,
    input logic [RE_COUNT_W-1:0]                 status_re_count,
    input logic [     SLOTS-1:0]                 status_pending
);

  localparam int unsigned NR = CPE ? NR_CPE : NR_HS;
  localparam int unsigned NT_MAX = CPE ? NT_MAX_CPE : NT_MAX_HS;

  logic first_cycle;
  logic env_legal;

  pmd_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_job_if u_job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_abort_if u_abort (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_status_if u_status (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if u_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Free stimulus
  assign u_ctrl.submit_valid       = submit_valid;
  assign u_ctrl.submit_image       = submit_image;
  assign u_ctrl.abort_valid        = abort_valid;
  assign u_ctrl.abort_id           = abort_id;
  assign u_ctrl.completion_pop     = completion_pop;
  assign u_job.start_ready         = start_ready;
  assign u_job.done_valid          = done_valid;
  assign u_job.done_slot           = done_slot;
  assign u_job.done_cut            = done_cut;
  assign u_abort.slot_busy         = slot_busy;
  assign u_abort.last_offered      = last_offered;
  assign u_abort.last_offered_slot = last_offered_slot;
  assign u_status.valid            = status_valid;
  assign u_status.slot             = status_slot;
  assign u_status.code             = grp_code_e'(status_code);
  assign u_status.job_last         = status_job_last;
  assign u_status.kbest            = status_kbest;
  assign u_status.re_count         = status_re_count;
  assign u_status.pending          = status_pending;

  pmd_job_queue #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .CPE   (CPE),
      .DMA   (DMA)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (u_ctrl.queue),
      .job      (u_job.queue),
      .abort_bus(u_abort.queue),
      .status   (u_status.sink),
      .fault    (u_fault.source)
  );

  pmd_job_queue_checker #(
      .NR (NR),
      .CPE(CPE),
      .DMA(DMA)
  ) u_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .submit_valid     (u_ctrl.submit_valid),
      .submit_accept    (u_ctrl.submit_accept),
      .submit_image     (u_ctrl.submit_image),
      .abort_valid      (u_ctrl.abort_valid),
      .abort_id         (u_ctrl.abort_id),
      .abort_done       (u_ctrl.abort_done),
      .abort_found      (u_ctrl.abort_found),
      .completion_pop   (u_ctrl.completion_pop),
      .completion_push  (u_ctrl.completion_push),
      .completion       (u_ctrl.completion),
      .completion_level (u_ctrl.completion_level),
      .slots_used       (u_ctrl.slots_used),
      .slot_held        (u_job_queue.slot_held),
      .start_valid      (u_job.start_valid),
      .start_ready      (u_job.start_ready),
      .start_id         (u_job.desc.job_id),
      .start_slot       (u_job.slot),
      .start_placeholder(u_job.placeholder),
      .pending_valid    (u_job.pending_valid),
      .job_abort_valid  (u_job.abort_valid),
      .job_abort_slot   (u_job.abort_slot),
      .status_valid     (u_status.valid),
      .status_slot      (u_status.slot),
      .status_code      (u_status.code),
      .status_job_last  (u_status.job_last),
      .done_valid       (u_job.done_valid),
      .done_slot        (u_job.done_slot),
      .done_cut         (u_job.done_cut),
      .context_held     (u_abort.slot_busy),
      .status_pending   (u_status.pending),
      .last_offered     (u_abort.last_offered),
      .last_offered_slot(u_abort.last_offered_slot),
      .fault_valid      (u_fault.valid),
      .fault_code       (u_fault.code),
      .fault_job_id     (u_fault.job_id),
      .env_legal        (env_legal)
  );

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Drive only what APB and the packer can produce
  r_env_legal :
  assume property (@(posedge clk) !rst_n || env_legal);

  // Reach the cases the proof is about
  logic popped;
  completion_t popped_record;

  assign popped        = rst_n && u_ctrl.completion_pop && u_ctrl.completion.valid;
  assign popped_record = u_ctrl.completion;

  c_refused_submit :
  cover property (@(posedge clk) rst_n && submit_valid && !u_ctrl.submit_accept);

  c_fifo_full :
  cover property (@(posedge clk) rst_n && u_ctrl.completion_level == (SLOT_W + 1)'(SLOTS));

  c_placeholder_record :
  cover property (@(posedge clk) popped && popped_record.code == JOB_DESC_ERROR &&
                  u_checker.rec_count == 3'd2);

  c_running_abort_record :
  cover property (@(posedge clk) popped && popped_record.code == JOB_ABORTED &&
                  popped_record.bad_groups == 16'd2);

  c_queued_abort_behind_running :
  cover property (@(posedge clk) rst_n && u_ctrl.abort_found && !u_checker.found_running &&
                  u_checker.running_count != '0 && u_checker.queued_count == 3'd2);

  // Tie each slot to its place in the checker's scoreboard
  // Slot release_ptr + k holds the k-th oldest held job. These lemmas make the
  // checker's properties inductive and are proved with them.
  logic lemma_ok;

  always_comb begin
    logic [  SLOT_W:0] rec_count;
    logic [  SLOT_W:0] pend_count;
    logic [  SLOT_W:0] start_offset;
    logic [  SLOT_W:0] position;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] other_slot;
    rec_count    = u_checker.rec_count;
    pend_count   = u_checker.pend_count;
    start_offset = u_job_queue.start_ptr - u_job_queue.push_ptr;
    lemma_ok     = start_offset <= pend_count && 32'(rec_count) + 32'(pend_count) <= SLOTS;
    lemma_ok &= u_job_queue.abort_request == u_checker.abort_pending;
    lemma_ok &= u_job_queue.abort_request_id == u_checker.abort_pending_id;
    lemma_ok &= u_job_queue.offer_request == u_checker.offer_pending;
    lemma_ok &= u_job_queue.offer_request_slot == u_checker.offer_pending_slot;
    for (int k = 0; k < SLOTS; k++) begin
      slot = SLOT_W'(u_job_queue.release_ptr + (SLOT_W + 1)'(k));
      if (k < 32'(rec_count)) begin
        lemma_ok &= u_job_queue.slot_recorded[slot];
        lemma_ok &= u_job_queue.slot_record[slot] == u_checker.rec[k];
      end else if (k < 32'(rec_count + pend_count)) begin
        position = (SLOT_W + 1)'(k) - rec_count;
        lemma_ok &= u_job_queue.desc[slot].job_id == u_checker.pend[position].id;
        lemma_ok &= u_job_queue.rejected[slot] == u_checker.pend[position].rejected;
        lemma_ok &= u_job_queue.aborted[slot] ==
            (u_checker.pend[position].queued_abort || u_checker.pend[position].aborted);
        lemma_ok &= u_job_queue.group_malformed[slot] == u_checker.pend[position].malformed;
        lemma_ok &= u_job_queue.group_aborted[slot] == u_checker.pend[position].group_aborted;
        lemma_ok &= u_job_queue.group_bus_error[slot] == u_checker.pend[position].bus_error;
        lemma_ok &= u_job_queue.bad_groups[slot] == u_checker.pend[position].bad;
        lemma_ok &= u_job_queue.input_cut[slot] == u_checker.pend[position].cut;
        if (DMA) begin
          lemma_ok &= u_job_queue.last_beat_seen[slot] == u_checker.pend[position].last_seen;
        end else if (u_checker.pend[position].last_seen && u_checker.pend[position].started &&
                     !u_checker.pend[position].finished) begin
          lemma_ok &= u_checker.offer_pending && u_checker.offer_pending_slot == slot;
        end
        if (u_checker.pend[position].cut) begin
          lemma_ok &= u_checker.pend[position].started && u_checker.pend[position].aborted;
        end
        if (u_checker.pend[position].rejected || u_checker.pend[position].queued_abort) begin
          lemma_ok &= u_job_queue.slot_placeholder[slot];
          lemma_ok &= !u_checker.pend[position].started && !u_checker.pend[position].aborted;
          lemma_ok &= !(u_checker.pend[position].rejected && u_checker.pend[position].queued_abort);
          lemma_ok &= u_checker.pend[position].bad == '0 && !u_checker.pend[position].malformed &&
              !u_checker.pend[position].group_aborted && !u_checker.pend[position].bus_error;
        end else if (!u_checker.pend[position].started) begin
          lemma_ok &= u_job_queue.slot_queued[slot];
          lemma_ok &= !u_checker.pend[position].aborted && u_checker.pend[position].bad == '0 &&
              !u_checker.pend[position].malformed && !u_checker.pend[position].group_aborted &&
              !u_checker.pend[position].bus_error;
        end else if (!u_checker.pend[position].finished) begin
          lemma_ok &= u_job_queue.slot_running[slot];
        end else begin
          lemma_ok &= u_job_queue.slot_finished[slot];
        end
        if (u_checker.pend[position].started) begin
          lemma_ok &= u_checker.pend[position].slot == slot;
          lemma_ok &= position < start_offset;
        end else if (!u_checker.pend[position].rejected &&
                     !u_checker.pend[position].queued_abort) begin
          lemma_ok &= position >= start_offset;
        end
        if (!u_checker.pend[position].started) begin
          lemma_ok &= !u_checker.pend[position].finished && !u_checker.pend[position].last_seen;
        end

        // A job that was accepted has an ID no older held job has
        if (!u_checker.pend[position].rejected) begin
          for (int older = 0; older < SLOTS; older++) begin
            if (older < k) begin
              other_slot = SLOT_W'(u_job_queue.release_ptr + (SLOT_W + 1)'(older));
              lemma_ok &= u_job_queue.desc[other_slot].job_id != u_checker.pend[position].id;
            end
          end
        end
      end else begin
        lemma_ok &= !u_job_queue.slot_held[slot];
      end
    end
  end

  a_lemma :
  assert property (@(posedge clk) !rst_n || lemma_ok);

  a_checker_armed :
  assert property (@(posedge clk) !rst_n || u_checker.reset_seen);

  // Reach a reset with a job running and a record after it
  logic reset_in_job;

  initial reset_in_job = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n && !first_cycle && u_checker.running_count != '0) reset_in_job <= 1'b1;
  end

  c_record_after_reset :
  cover property (@(posedge clk) popped && reset_in_job);

endmodule
