// Job queue and completion records

module pmd_job_queue
  import pmd_pkg::*;
#(
    parameter int unsigned NR     = NR_HS,
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter bit          CPE    = 1'b0,
    parameter bit          DMA    = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
          pmd_ctrl_if.queue   ctrl,
          pmd_job_if.queue    job,
          pmd_abort_if.queue  abort_bus,
          pmd_status_if.sink  status,
          pmd_fault_if.source fault
);

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_QUEUED,
    SLOT_RUNNING,
    SLOT_FINISHED,
    SLOT_PLACEHOLDER,
    SLOT_RECORDED
  } slot_state_e;

  typedef logic [SLOT_W:0] pointer_t;

  // Layers are checked against NR, so the datapath must cover NR layers
  if (NT_MAX < NR) begin : g_layers_check
    $error("NT_MAX %0d is below NR %0d", NT_MAX, NR);
  end

  localparam logic [GROUP_COUNT_W-1:0] BAD_GROUPS_MAX = '1;

  // Slot state
  slot_state_e                     state              [SLOTS];
  desc_t                           desc               [SLOTS];
  logic        [        SLOTS-1:0] rejected;
  logic        [        SLOTS-1:0] aborted;
  logic        [        SLOTS-1:0] group_malformed;
  logic        [        SLOTS-1:0] group_aborted;
  logic        [        SLOTS-1:0] group_bus_error;
  logic        [GROUP_COUNT_W-1:0] bad_groups         [SLOTS];
  logic        [        SLOTS-1:0] at_ingest;
  logic        [        SLOTS-1:0] input_cut;
  logic        [        SLOTS-1:0] last_beat_seen;
  logic        [        SLOTS-1:0] status_waiting;

  // Order pointers, one wrap bit above the slot index
  pointer_t                        alloc_ptr;
  pointer_t                        start_ptr;
  pointer_t                        push_ptr;
  pointer_t                        release_ptr;
  logic        [       SLOT_W-1:0] alloc_slot;
  logic        [       SLOT_W-1:0] start_slot;
  logic        [       SLOT_W-1:0] push_slot;
  logic        [       SLOT_W-1:0] release_slot;

  // Slot views for the checker and the ID compare
  logic        [        SLOTS-1:0] slot_held;
  logic        [        SLOTS-1:0] slot_queued;
  logic        [        SLOTS-1:0] slot_running;
  logic        [        SLOTS-1:0] slot_finished;
  logic        [        SLOTS-1:0] slot_placeholder;
  logic        [        SLOTS-1:0] slot_recorded;
  logic        [     JOB_ID_W-1:0] slot_id            [SLOTS];
  completion_t                     slot_record        [SLOTS];

  desc_t                           submit_desc;
  fault_code_e                     submit_fault;
  logic                            submit_take;
  logic                            start_pending;
  logic                            start_take;
  logic                            start_skip;
  logic                            push_take;
  logic                            pop_take;
  logic                            abort_request;
  logic        [     JOB_ID_W-1:0] abort_request_id;
  logic                            offer_request;
  logic        [       SLOT_W-1:0] offer_request_slot;
  logic                            abort_offered;
  logic        [        SLOTS-1:0] abort_match;
  logic        [        SLOTS-1:0] last_status;
  logic        [       SLOT_W-1:0] abort_slot;
  logic                            status_take;
  logic        [        SLOTS-1:0] cut_drained;

  assign alloc_slot   = alloc_ptr[SLOT_W-1:0];
  assign start_slot   = start_ptr[SLOT_W-1:0];
  assign push_slot    = push_ptr[SLOT_W-1:0];
  assign release_slot = release_ptr[SLOT_W-1:0];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_held[slot]        = state[slot] != SLOT_FREE;
      slot_queued[slot]      = state[slot] == SLOT_QUEUED;
      slot_running[slot]     = state[slot] == SLOT_RUNNING;
      slot_finished[slot]    = state[slot] == SLOT_FINISHED;
      slot_placeholder[slot] = state[slot] == SLOT_PLACEHOLDER;
      slot_recorded[slot]    = state[slot] == SLOT_RECORDED;
      slot_id[slot]          = desc[slot].job_id;
    end
  end

  // Decode and check the staged image
  pmd_desc_check #(
      .NR (NR),
      .CPE(CPE)
  ) u_desc_check (
      .image  (ctrl.submit_image),
      .held   (slot_held),
      .held_id(slot_id),
      .desc   (submit_desc),
      .fault  (submit_fault)
  );

  // Accept a submit while the next slot in order is free
  assign ctrl.submit_accept = state[alloc_slot] == SLOT_FREE;
  assign submit_take        = ctrl.submit_valid && ctrl.submit_accept;

  // Hold an abort for a cycle
  // The packer reports a status beat in the cycle after its handshake, so an
  // abort is judged a cycle after its write. A job whose last beat left in the
  // cycle of the write is then reported here and is not found, and so is one
  // whose last beat was offered in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_request      <= 1'b0;
      abort_request_id   <= '0;
      offer_request      <= 1'b0;
      offer_request_slot <= '0;
    end else begin
      abort_request      <= ctrl.abort_valid;
      abort_request_id   <= ctrl.abort_id;
      offer_request      <= abort_bus.last_offered;
      offer_request_slot <= abort_bus.last_offered_slot;
    end
  end

  // Find the job the abort names
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      last_status[slot] = (status.valid && status.job_last && status.slot == SLOT_W'(slot)) ||
          (offer_request && offer_request_slot == SLOT_W'(slot)) || last_beat_seen[slot];
      abort_match[slot] = abort_request && desc[slot].job_id == abort_request_id &&
          (slot_queued[slot] || (slot_running[slot] && !aborted[slot] && !last_status[slot]));
    end
  end

  assign ctrl.abort_done  = abort_request;
  assign ctrl.abort_found = abort_match != '0;

  always_comb begin
    abort_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (abort_match[slot]) abort_slot = SLOT_W'(slot);
    end
  end

  // Present the oldest queued job to ingest
  // Placeholders are stepped over here, so ingest only ever sees jobs that
  // carry packets. An abort of the presented job withdraws it from the cycle of
  // the write, so that the job cannot start before the abort is judged.
  assign start_pending = start_ptr != alloc_ptr;
  assign abort_offered = ctrl.abort_valid && desc[start_slot].job_id == ctrl.abort_id;
  assign job.start_valid = start_pending && slot_queued[start_slot] && !abort_offered &&
      !abort_match[start_slot];
  assign job.desc = desc[start_slot];
  assign job.slot = start_slot;
  assign job.placeholder = 1'b0;
  assign job.start_withdraw = start_pending && slot_queued[start_slot] &&
      (abort_offered || abort_match[start_slot]);
  assign start_take = job.start_valid && job.start_ready;
  assign start_skip = start_pending && slot_placeholder[start_slot];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      job.pending_valid[slot] = slot_queued[slot];
      job.pending_id[slot]    = desc[slot].job_id;
    end
  end

  // Push the next record in submit order
  assign push_take = push_ptr != alloc_ptr &&
      (slot_finished[push_slot] || slot_placeholder[push_slot]);
  assign pop_take = ctrl.completion_pop && slot_recorded[release_slot];
  assign status_take = status.valid && slot_running[status.slot];

  // Finish a job cut at ingest once its last context is freed
  // A group whose status beat has left the core but not yet reached memory
  // still counts, so that the record follows the job's last status block.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      cut_drained[slot] = slot_running[slot] && input_cut[slot] && !abort_bus.slot_busy[slot] &&
          !status_waiting[slot];
    end
  end

  assign abort_bus.job_aborted = aborted;

  // Build each slot's record
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_record[slot]            = '0;
      slot_record[slot].valid      = 1'b1;
      slot_record[slot].job_id     = desc[slot].job_id;
      slot_record[slot].bad_groups = bad_groups[slot];
      if (rejected[slot]) begin
        slot_record[slot].code = JOB_DESC_ERROR;
      end else if (aborted[slot] || group_aborted[slot]) begin
        slot_record[slot].code = JOB_ABORTED;
      end else if (group_bus_error[slot]) begin
        slot_record[slot].code = JOB_BUS_ERROR;
      end else if (group_malformed[slot]) begin
        slot_record[slot].code = JOB_GROUP_ERROR;
      end else begin
        slot_record[slot].code = JOB_OK;
      end
    end
  end

  // Records wait in their slots until popped
  // The completion FIFO is the run of recorded slots from the release pointer,
  // so it is exactly as deep as the slots and cannot overflow.
  assign ctrl.completion       = slot_recorded[release_slot] ? slot_record[release_slot] : '0;
  assign ctrl.completion_level = push_ptr - release_ptr;
  assign ctrl.completion_push  = push_take;
  assign ctrl.slots_used       = alloc_ptr - release_ptr;
  assign ctrl.ingest_busy      = at_ingest != '0;

  // Advance the order pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr   <= '0;
      start_ptr   <= '0;
      push_ptr    <= '0;
      release_ptr <= '0;
    end else begin
      if (submit_take) alloc_ptr <= alloc_ptr + 1'b1;
      if (start_take || start_skip) start_ptr <= start_ptr + 1'b1;
      if (push_take) push_ptr <= push_ptr + 1'b1;
      if (pop_take) release_ptr <= release_ptr + 1'b1;
    end
  end

  // Update each slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        state[slot]      <= SLOT_FREE;
        desc[slot]       <= '0;
        bad_groups[slot] <= '0;
      end
      rejected        <= '0;
      aborted         <= '0;
      group_malformed <= '0;
      group_aborted   <= '0;
      at_ingest       <= '0;
      input_cut       <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin

        // Take a submitted descriptor
        if (submit_take && alloc_slot == SLOT_W'(slot)) begin
          state[slot]           <= (submit_fault == FAULT_NONE) ? SLOT_QUEUED : SLOT_PLACEHOLDER;
          desc[slot]            <= submit_desc;
          rejected[slot]        <= submit_fault != FAULT_NONE;
          aborted[slot]         <= 1'b0;
          group_malformed[slot] <= 1'b0;
          group_aborted[slot]   <= 1'b0;
          bad_groups[slot]      <= '0;
          input_cut[slot]       <= 1'b0;
        end

        // Start or abort a queued job
        if (start_take && start_slot == SLOT_W'(slot)) begin
          state[slot]     <= SLOT_RUNNING;
          at_ingest[slot] <= 1'b1;
        end
        if (abort_match[slot]) begin
          aborted[slot] <= 1'b1;
        end
        if (abort_match[slot] && slot_queued[slot]) begin
          state[slot] <= SLOT_PLACEHOLDER;
        end

        // Collect group status
        if (status_take && status.slot == SLOT_W'(slot)) begin
          if (status.code != GRP_OK && bad_groups[slot] != BAD_GROUPS_MAX) begin
            bad_groups[slot] <= bad_groups[slot] + 1'b1;
          end
          if (status.code == GRP_MALFORMED) group_malformed[slot] <= 1'b1;
          if (status.code == GRP_ABORTED) group_aborted[slot] <= 1'b1;
          if (status.job_last) state[slot] <= SLOT_FINISHED;
        end

        // Track the job at ingest
        if (job.done_valid && job.done_slot == SLOT_W'(slot)) begin
          at_ingest[slot] <= 1'b0;
        end
        if (job.done_valid && job.done_cut && job.done_slot == SLOT_W'(slot)) begin
          input_cut[slot] <= 1'b1;
        end
        if (cut_drained[slot]) begin
          state[slot] <= SLOT_FINISHED;
        end

        // Push and release records
        if (push_take && push_slot == SLOT_W'(slot)) begin
          state[slot] <= SLOT_RECORDED;
        end
        if (pop_take && release_slot == SLOT_W'(slot)) begin
          state[slot]     <= SLOT_FREE;
          at_ingest[slot] <= 1'b0;
        end
      end
    end
  end

  // Keep read errors, pending status and offered last beats for the DMA
  // With the DMA a status beat that has left the core is retired some cycles
  // later, and an abort in between must still be too late. Without it the
  // status follows the handshake of the beat in the next cycle.
  if (DMA) begin : g_dma
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_bus_error <= '0;
        last_beat_seen  <= '0;
      end else begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (submit_take && alloc_slot == SLOT_W'(slot)) begin
            group_bus_error[slot] <= 1'b0;
            last_beat_seen[slot]  <= 1'b0;
          end
          if (offer_request && offer_request_slot == SLOT_W'(slot) && slot_running[slot]) begin
            last_beat_seen[slot] <= 1'b1;
          end
          if (status_take && status.slot == SLOT_W'(slot) && status.code == GRP_BUS_ERROR) begin
            group_bus_error[slot] <= 1'b1;
          end
        end
      end
    end

    assign status_waiting = status.pending;
  end else begin : g_no_dma
    logic unused_pending;
    assign unused_pending  = ^status.pending;
    assign group_bus_error = '0;
    assign last_beat_seen  = '0;
    assign status_waiting  = '0;
  end

  // Pass aborts of running jobs to ingest
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.abort_valid <= 1'b0;
      job.abort_slot  <= '0;
    end else begin
      job.abort_valid <= ctrl.abort_found && slot_running[abort_slot];
      job.abort_slot  <= abort_slot;
    end
  end

  // Raise descriptor and abort faults a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault.valid       <= 1'b0;
      fault.code        <= FAULT_NONE;
      fault.job_id      <= '0;
      fault.group_index <= '0;
    end else begin
      fault.valid       <= 1'b0;
      fault.group_index <= '0;
      if (submit_take && submit_fault != FAULT_NONE) begin
        fault.valid  <= 1'b1;
        fault.code   <= submit_fault;
        fault.job_id <= submit_desc.job_id;
      end else if (ctrl.abort_found) begin
        fault.valid  <= 1'b1;
        fault.code   <= FAULT_ABORTED;
        fault.job_id <= abort_request_id;
      end
    end
  end

endmodule
