// Abort of started jobs

interface pmd_abort_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Jobs aborted after their start, by slot, held until the slot is refilled
  logic [     SLOTS-1:0] job_aborted;

  // Slots that still hold a group context at the packer
  logic [     SLOTS-1:0] slot_busy;

  // A job's last status beat is offered on the LLR stream
  logic                  last_offered;
  logic [    SLOT_W-1:0] last_offered_slot;

  // RE issue done with a context, and the REs it issued for it
  logic                  issue_end_valid;
  logic [     CTX_W-1:0] issue_end_ctx;
  logic [RE_COUNT_W-1:0] issue_end_count;

  modport queue(output job_aborted, input slot_busy, input last_offered, input last_offered_slot);

  modport issue(
      input job_aborted,
      output issue_end_valid,
      output issue_end_ctx,
      output issue_end_count
  );

  modport pack(
      input job_aborted,
      input issue_end_valid,
      input issue_end_ctx,
      input issue_end_count,
      output slot_busy,
      output last_offered,
      output last_offered_slot
  );

  modport monitor(
      input job_aborted,
      input slot_busy,
      input last_offered,
      input last_offered_slot,
      input issue_end_valid,
      input issue_end_ctx,
      input issue_end_count
  );

endinterface
