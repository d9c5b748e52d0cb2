// Job queue checker

module pmd_job_queue_checker
  import pmd_pkg::*;
#(
    parameter int unsigned NR  = NR_HS,
    parameter bit          CPE = 1'b0,
    parameter bit          DMA = 1'b0
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         submit_valid,
    input  logic                                         submit_accept,
    input  logic        [DESC_WORDS-1:0][APB_DATA_W-1:0] submit_image,
    input  logic                                         abort_valid,
    input  logic        [  JOB_ID_W-1:0]                 abort_id,
    input  logic                                         abort_done,
    input  logic                                         abort_found,
    input  logic                                         completion_pop,
    input  logic                                         completion_push,
    input  completion_t                                  completion,
    input  logic        [      SLOT_W:0]                 completion_level,
    input  logic        [      SLOT_W:0]                 slots_used,
    input  logic        [     SLOTS-1:0]                 slot_held,
    input  logic                                         start_valid,
    input  logic                                         start_ready,
    input  logic        [  JOB_ID_W-1:0]                 start_id,
    input  logic        [    SLOT_W-1:0]                 start_slot,
    input  logic                                         start_placeholder,
    input  logic        [     SLOTS-1:0]                 pending_valid,
    input  logic                                         job_abort_valid,
    input  logic        [    SLOT_W-1:0]                 job_abort_slot,
    input  logic                                         status_valid,
    input  logic        [    SLOT_W-1:0]                 status_slot,
    input  grp_code_e                                    status_code,
    input  logic                                         status_job_last,
    input  logic                                         done_valid,
    input  logic        [    SLOT_W-1:0]                 done_slot,
    input  logic                                         done_cut,
    input  logic        [     SLOTS-1:0]                 context_held,
    input  logic        [     SLOTS-1:0]                 status_pending,
    input  logic                                         last_offered,
    input  logic        [    SLOT_W-1:0]                 last_offered_slot,
    input  logic                                         fault_valid,
    input  fault_code_e                                  fault_code,
    input  logic        [  JOB_ID_W-1:0]                 fault_job_id,
    output logic                                         env_legal
);

  localparam int unsigned MIN_RBS = CPE ? MIN_RBS_CPE : MIN_RBS_HS;
  localparam logic [GROUP_COUNT_W-1:0] BAD_MAX = '1;

  // One accepted job whose record is not pushed yet
  typedef struct packed {
    logic [JOB_ID_W-1:0]      id;
    logic                     rejected;
    logic                     queued_abort;
    logic                     started;
    logic [SLOT_W-1:0]        slot;
    logic                     finished;
    logic                     aborted;
    logic                     cut;
    logic                     last_seen;
    logic                     malformed;
    logic                     group_aborted;
    logic                     bus_error;
    logic [GROUP_COUNT_W-1:0] bad;
  } entry_t;

  // Scoreboard, oldest first
  entry_t                     pend                    [SLOTS];
  logic        [    SLOT_W:0] pend_count;
  completion_t                rec                     [SLOTS];
  logic        [    SLOT_W:0] rec_count;
  entry_t                     pend_next               [SLOTS];
  logic        [    SLOT_W:0] pend_count_next;
  completion_t                rec_next                [SLOTS];
  logic        [    SLOT_W:0] rec_count_next;

  // Expected events
  fault_code_e                expect_reject;
  logic                       expect_found;
  logic        [   SLOTS-1:0] found_entry;
  logic                       found_running;
  logic        [  SLOT_W-1:0] found_slot;
  logic                       oldest_valid;
  logic        [JOB_ID_W-1:0] oldest_id;
  logic        [    SLOT_W:0] oldest_index;
  logic        [    SLOT_W:0] queued_count;
  logic        [    SLOT_W:0] running_count;
  logic                       status_known;
  logic                       cut_known;
  logic        [   SLOTS-1:0] running_slots;
  logic                       slot_busy;
  logic                       start_take;
  logic                       pop_take;
  logic                       submit_take;
  logic        [    SLOT_W:0] held_count;
  logic                       record_ok;
  logic                       accept_ok;
  logic                       used_ok;
  logic                       level_ok;
  logic                       overflow_ok;
  logic                       underflow_ok;
  logic                       progress_ok;
  logic                       prompt_ok;
  logic                       start_ok;
  logic                       held_ok;
  logic                       offer_ok;
  logic                       pending_ok;
  logic                       found_ok;
  logic                       ingest_ok;
  logic                       fault_ok;
  completion_t                head_record;
  logic                       unused_image;
  logic                       reset_seen;
  logic                       checking;
  logic                       handset_legal;

  // Registered expectations for the next cycle
  logic                       fault_expected;
  fault_code_e                fault_expected_code;
  logic        [JOB_ID_W-1:0] fault_expected_id;
  logic                       job_abort_expected;
  logic        [  SLOT_W-1:0] job_abort_expected_slot;
  logic                       abort_pending;
  logic        [JOB_ID_W-1:0] abort_pending_id;
  logic                       offer_pending;
  logic        [  SLOT_W-1:0] offer_pending_slot;
  logic                       start_waiting;
  logic        [JOB_ID_W-1:0] start_waiting_id;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking     = rst_n && reset_seen;
  assign unused_image = ^submit_image;
  assign start_take   = start_valid && start_ready;
  assign pop_take     = completion_pop && rec_count != '0;
  assign submit_take  = submit_valid && submit_accept;

  // Record the oldest job should produce
  always_comb begin
    head_record            = '0;
    head_record.valid      = 1'b1;
    head_record.job_id     = pend[0].id;
    head_record.bad_groups = pend[0].bad;
    if (pend[0].rejected) head_record.code = JOB_DESC_ERROR;
    else if (pend[0].queued_abort || pend[0].aborted || pend[0].group_aborted)
      head_record.code = JOB_ABORTED;
    else if (pend[0].bus_error) head_record.code = JOB_BUS_ERROR;
    else if (pend[0].malformed) head_record.code = JOB_GROUP_ERROR;
    else head_record.code = JOB_OK;
  end

  // Check the descriptor rules in their order
  always_comb begin
    logic field_error;
    logic dup;
    logic [JOB_ID_W-1:0] id;
    logic [3:0] layers;
    logic [4:0] k;
    logic [2:0] rbs;
    id = submit_image[0][7:0];
    layers = submit_image[0][11:8];
    k = submit_image[0][20:16];
    rbs = submit_image[3][2:0];
    field_error = layers == 4'd0 || 32'(layers) > NR || submit_image[0][13:12] == 2'd3 ||
        k == 5'd0 || 32'(k) > K_MAX || submit_image[0][25:24] == 2'd3 ||
        submit_image[2][22:16] == 7'd0 || 32'(rbs) < MIN_RBS || 32'(rbs) > MAX_RBS ||
        submit_image[3][31:16] == 16'd0;
    if (CPE && (submit_image[4][3:0] != 4'd0 || submit_image[6][3:0] != 4'd0 ||
                submit_image[8][3:0] != 4'd0)) begin
      field_error = 1'b1;
    end
    dup = 1'b0;
    for (int index = 0; index < SLOTS; index++) begin
      if (index < 32'(pend_count) && pend[index].id == id) dup = 1'b1;
      if (index < 32'(rec_count) && rec[index].job_id == id) dup = 1'b1;
    end
    if (field_error) expect_reject = FAULT_DESC_FIELD;
    else if (dup) expect_reject = FAULT_DESC_DUP_ID;
    else expect_reject = FAULT_NONE;
  end

  // Find the job an abort should hit, the oldest queued job and the running jobs
  always_comb begin
    found_entry   = '0;
    found_running = 1'b0;
    found_slot    = '0;
    oldest_valid  = 1'b0;
    oldest_id     = '0;
    oldest_index  = '0;
    queued_count  = '0;
    running_count = '0;
    status_known  = 1'b0;
    cut_known     = 1'b0;
    running_slots = '0;
    slot_busy     = 1'b0;
    for (int index = SLOTS - 1; index >= 0; index--) begin
      if (index < 32'(pend_count) && !pend[index].rejected && !pend[index].queued_abort) begin
        if (!pend[index].started) begin
          queued_count = queued_count + 1'b1;
          oldest_valid = 1'b1;
          oldest_id    = pend[index].id;
          oldest_index = (SLOT_W + 1)'(index);
        end else if (!pend[index].finished) begin
          running_count = running_count + 1'b1;
          if (status_valid && status_slot == pend[index].slot) status_known = 1'b1;
          running_slots[pend[index].slot] = 1'b1;
          if (done_slot == pend[index].slot && pend[index].aborted && !pend[index].cut) begin
            cut_known = 1'b1;
          end
          if (start_slot == pend[index].slot) slot_busy = 1'b1;
        end
        if (abort_pending && pend[index].id == abort_pending_id &&
            (!pend[index].started || (!pend[index].finished && !pend[index].aborted &&
             !(status_valid && status_job_last && status_slot == pend[index].slot) &&
             !(offer_pending && offer_pending_slot == pend[index].slot) &&
             !pend[index].last_seen))) begin
          found_entry[index] = 1'b1;
          found_running      = pend[index].started;
          found_slot         = pend[index].slot;
        end
      end
    end
    expect_found = found_entry != '0;
  end

  // Advance the scoreboard
  always_comb begin
    pend_next       = pend;
    pend_count_next = pend_count;
    rec_next        = rec;
    rec_count_next  = rec_count;

    for (int index = 0; index < SLOTS; index++) begin
      if (index < 32'(pend_count)) begin
        if (start_take && (SLOT_W + 1)'(index) == oldest_index && oldest_valid) begin
          pend_next[index].started = 1'b1;
          pend_next[index].slot    = start_slot;
        end
        if (found_entry[index] && !pend[index].started) pend_next[index].queued_abort = 1'b1;
        if (found_entry[index] && pend[index].started) pend_next[index].aborted = 1'b1;
        if (offer_pending && offer_pending_slot == pend[index].slot && pend[index].started &&
            !pend[index].finished) begin
          pend_next[index].last_seen = 1'b1;
        end
        if (status_valid && pend[index].started && !pend[index].finished &&
            status_slot == pend[index].slot) begin
          if (status_code != GRP_OK && pend[index].bad != BAD_MAX) begin
            pend_next[index].bad = pend[index].bad + 1'b1;
          end
          if (status_code == GRP_MALFORMED) pend_next[index].malformed = 1'b1;
          if (status_code == GRP_ABORTED) pend_next[index].group_aborted = 1'b1;
          if (status_code == GRP_BUS_ERROR) pend_next[index].bus_error = 1'b1;
          if (status_job_last) pend_next[index].finished = 1'b1;
        end

        // An input cut by an abort ends the job once its slot holds no context
        // and has no status on its way to memory
        if (done_valid && done_cut && pend[index].started && !pend[index].finished &&
            done_slot == pend[index].slot) begin
          pend_next[index].cut = 1'b1;
        end
        if (pend[index].cut && !pend[index].finished && !context_held[pend[index].slot] &&
            !(DMA && status_pending[pend[index].slot])) begin
          pend_next[index].finished = 1'b1;
        end
      end
    end

    // Pop the record queue
    if (pop_take) begin
      for (int index = 0; index < SLOTS - 1; index++) rec_next[index] = rec_next[index+1];
      rec_count_next = rec_count_next - 1'b1;
    end

    // Move the oldest job to the record queue
    if (completion_push && pend_count != '0) begin
      rec_next[rec_count_next[SLOT_W-1:0]] = head_record;
      rec_count_next = rec_count_next + 1'b1;
      for (int index = 0; index < SLOTS - 1; index++) pend_next[index] = pend_next[index+1];
      pend_count_next = pend_count_next - 1'b1;
    end

    // Append an accepted submit
    if (submit_take && pend_count_next < (SLOT_W + 1)'(SLOTS)) begin
      pend_next[pend_count_next[SLOT_W-1:0]] = '{
          id: submit_image[0][7:0],
          rejected: expect_reject != FAULT_NONE,
          default: '0
      };
      pend_count_next = pend_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < SLOTS; index++) begin
        pend[index] <= '0;
        rec[index]  <= '0;
      end
      pend_count              <= '0;
      rec_count               <= '0;
      fault_expected          <= 1'b0;
      fault_expected_code     <= FAULT_NONE;
      fault_expected_id       <= '0;
      job_abort_expected      <= 1'b0;
      job_abort_expected_slot <= '0;
      abort_pending           <= 1'b0;
      abort_pending_id        <= '0;
      offer_pending           <= 1'b0;
      offer_pending_slot      <= '0;
      start_waiting           <= 1'b0;
      start_waiting_id        <= '0;
    end else begin
      pend           <= pend_next;
      pend_count     <= pend_count_next;
      rec            <= rec_next;
      rec_count      <= rec_count_next;
      fault_expected <= (submit_take && expect_reject != FAULT_NONE) || expect_found;
      if (submit_take && expect_reject != FAULT_NONE) begin
        fault_expected_code <= expect_reject;
        fault_expected_id   <= submit_image[0][7:0];
      end else begin
        fault_expected_code <= FAULT_ABORTED;
        fault_expected_id   <= abort_pending_id;
      end
      job_abort_expected      <= expect_found && found_running;
      job_abort_expected_slot <= found_slot;
      abort_pending           <= abort_valid;
      abort_pending_id        <= abort_id;
      offer_pending           <= last_offered;
      offer_pending_slot      <= last_offered_slot;
      start_waiting           <= start_valid && !start_ready;
      start_waiting_id        <= start_id;
    end
  end

  assign held_count = pend_count + rec_count;

  // Check expressions, one per property
  assign accept_ok = submit_accept == (held_count < (SLOT_W + 1)'(SLOTS));
  assign used_ok = slots_used == held_count && (SLOT_W + 1)'($countones(slot_held)) == held_count;
  assign level_ok = completion_level == rec_count;
  assign overflow_ok = !completion_push || completion_level < (SLOT_W + 1)'(SLOTS);
  assign underflow_ok = !completion_push || pend_count != '0;
  assign record_ok = rec_count == '0 ? completion == '0 : completion == rec[0];
  assign progress_ok = pend_count == '0 || running_count != '0 || start_valid || abort_valid ||
      abort_pending || completion_push;
  assign prompt_ok = pend_count == '0 || !(pend[0].finished || pend[0].rejected ||
      pend[0].queued_abort) || completion_push;
  assign start_ok = !start_take || oldest_valid && start_id == oldest_id && !slot_busy;
  assign held_ok = !start_waiting || start_valid && start_id == start_waiting_id ||
      abort_valid && abort_id == start_waiting_id;
  assign offer_ok = !start_valid || !start_placeholder;
  assign pending_ok = (SLOT_W + 1)'($countones(pending_valid)) == queued_count;
  assign found_ok = abort_done == abort_pending && (!abort_pending || abort_found == expect_found);
  assign ingest_ok = job_abort_valid == job_abort_expected &&
      (!job_abort_valid || job_abort_slot == job_abort_expected_slot);
  assign fault_ok = fault_valid == fault_expected &&
      (!fault_valid || fault_code == fault_expected_code && fault_job_id == fault_expected_id);

  // Legal stimulus: one APB access at a time, status and pending groups only for
  // running jobs, an input cut only for a running job that was aborted
  assign env_legal = !(submit_valid && (abort_valid || abort_pending)) &&
      !(abort_valid && abort_pending) && (!status_valid || status_known) &&
      (!DMA || (status_pending & ~running_slots) == '0) &&
      (!(done_valid && done_cut) || cut_known) && (DMA || handset_legal);

  // Without the DMA no group reports a read error, and the packer reports the
  // status of a job's last beat in the cycle after its handshake, which is the
  // first cycle in which the beat is no longer offered
  assign handset_legal = !(status_valid && status_code == GRP_BUS_ERROR) &&
      (!offer_pending || !running_slots[offer_pending_slot] ||
       (last_offered && last_offered_slot == offer_pending_slot) ||
       (status_valid && status_job_last && status_slot == offer_pending_slot));

  a_env_legal :
  assert property (@(posedge clk) !checking || env_legal)
  else
    $error(
        "illegal stimulus: commands overlap, status for slot %0d or pending %b unexpected",
        status_slot,
        status_pending & ~running_slots
    );

  // Slots and completion FIFO
  a_accept :
  assert property (@(posedge clk) !checking || accept_ok)
  else $error("submit_accept %0b with %0d jobs held", submit_accept, held_count);

  a_slots_used :
  assert property (@(posedge clk) !checking || used_ok)
  else
    $error("%0d slots used, %0d held, expected %0d", slots_used, $countones(slot_held), held_count);

  a_fifo_level :
  assert property (@(posedge clk) !checking || level_ok)
  else $error("completion level %0d, expected %0d", completion_level, rec_count);

  a_fifo_no_overflow :
  assert property (@(posedge clk) !checking || overflow_ok)
  else $error("record pushed into a full completion FIFO");

  a_fifo_no_underflow :
  assert property (@(posedge clk) !checking || underflow_ok)
  else $error("record pushed with no job outstanding");

  // Records come out once each, in submit order, with their codes
  a_record_in_order :
  assert property (@(posedge clk) !checking || record_ok)
  else $error("completion head %h, expected %h", completion, rec[0]);

  a_record_progress :
  assert property (@(posedge clk) !checking || progress_ok)
  else $error("oldest job neither running, offered nor recorded");

  // The oldest job's record is pushed in the cycle after its last status or its cut ends
  a_record_prompt :
  assert property (@(posedge clk) !checking || prompt_ok)
  else $error("oldest job %0d finished but its record was not pushed", pend[0].id);

  // Jobs start once each, in submit order
  a_start_order :
  assert property (@(posedge clk) !checking || start_ok)
  else $error("job %0d started in slot %0d, expected job %0d", start_id, start_slot, oldest_id);

  a_start_held :
  assert property (@(posedge clk) !checking || held_ok)
  else $error("job start withdrawn without an abort");

  a_start_no_placeholder :
  assert property (@(posedge clk) !checking || offer_ok)
  else $error("placeholder offered to ingest");

  a_pending_count :
  assert property (@(posedge clk) !checking || pending_ok)
  else $error("%0d jobs pending, expected %0d", $countones(pending_valid), queued_count);

  // Aborts and faults
  a_abort_found :
  assert property (@(posedge clk) !checking || found_ok)
  else
    $error("abort of job %0d found %0b, expected %0b", abort_pending_id, abort_found, expect_found);

  a_abort_to_ingest :
  assert property (@(posedge clk) !checking || ingest_ok)
  else $error("abort towards ingest %0b slot %0d unexpected", job_abort_valid, job_abort_slot);

  a_fault_event :
  assert property (@(posedge clk) !checking || fault_ok)
  else $error("fault %0b code %0d job %0d unexpected", fault_valid, fault_code, fault_job_id);

endmodule
