// Job queue to ingest

interface pmd_job_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Job start, in submit order
  logic                 start_valid;
  logic                 start_ready;
  desc_t                desc;
  logic  [  SLOT_W-1:0] slot;
  logic                 placeholder;

  // Offer withdrawn because the offered job is being aborted
  logic                 start_withdraw;

  // Queued jobs behind the one at ingest that are not placeholders
  logic  [   SLOTS-1:0] pending_valid;
  logic  [JOB_ID_W-1:0] pending_id     [SLOTS];

  // Input of a job finished or ended early
  // done_cut marks an input ended by an abort. It is raised only once every
  // group read of the job holds a context, and the queue then completes the job
  // when no context of its slot is left, because no group carries job_last.
  logic                 done_valid;
  logic  [  SLOT_W-1:0] done_slot;
  logic                 done_cut;

  // Abort of a job that ingest holds
  logic                 abort_valid;
  logic  [  SLOT_W-1:0] abort_slot;

  modport queue(
      output start_valid,
      output desc,
      output slot,
      output placeholder,
      output start_withdraw,
      output pending_valid,
      output pending_id,
      output abort_valid,
      output abort_slot,
      input start_ready,
      input done_valid,
      input done_slot,
      input done_cut
  );

  modport ingest(
      input start_valid,
      input desc,
      input slot,
      input placeholder,
      input start_withdraw,
      input pending_valid,
      input pending_id,
      input abort_valid,
      input abort_slot,
      output start_ready,
      output done_valid,
      output done_slot,
      output done_cut
  );

  modport core(
      output start_valid,
      output start_ready,
      output desc,
      output slot,
      output placeholder,
      output start_withdraw,
      output pending_valid,
      output pending_id,
      output abort_valid,
      output abort_slot,
      output done_valid,
      output done_slot,
      output done_cut
  );

  modport monitor(
      input start_valid,
      input start_ready,
      input desc,
      input slot,
      input placeholder,
      input start_withdraw,
      input pending_valid,
      input pending_id,
      input abort_valid,
      input abort_slot,
      input done_valid,
      input done_slot,
      input done_cut
  );

endinterface
