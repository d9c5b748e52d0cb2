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

  // RE issue done with a context, and the REs it issued for it
  logic                  issue_end_valid;
  logic [     CTX_W-1:0] issue_end_ctx;
  logic [RE_COUNT_W-1:0] issue_end_count;

  modport queue(output job_aborted, input slot_busy);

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
      output slot_busy
  );

  modport monitor(
      input job_aborted,
      input slot_busy,
      input issue_end_valid,
      input issue_end_ctx,
      input issue_end_count
  );

endinterface
