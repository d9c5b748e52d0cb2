// Register file to job queue

interface pmd_ctrl_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Submit of the staged descriptor, refused when no slot is free
  logic                                         submit_valid;
  logic                                         submit_accept;
  logic        [DESC_WORDS-1:0][APB_DATA_W-1:0] submit_image;

  // Abort by job ID, answered in the cycle after the write
  logic                                         abort_valid;
  logic        [  JOB_ID_W-1:0]                 abort_id;
  logic                                         abort_done;
  logic                                         abort_found;

  // Completion FIFO head, pop and level
  logic                                         completion_pop;
  logic                                         completion_push;
  completion_t                                  completion;
  logic        [      SLOT_W:0]                 completion_level;

  // Queue state for STATUS
  logic        [      SLOT_W:0]                 slots_used;
  logic                                         ingest_busy;

  modport regs(
      output submit_valid,
      output submit_image,
      output abort_valid,
      output abort_id,
      output completion_pop,
      input submit_accept,
      input abort_done,
      input abort_found,
      input completion_push,
      input completion,
      input completion_level,
      input slots_used,
      input ingest_busy
  );

  modport queue(
      input submit_valid,
      input submit_image,
      input abort_valid,
      input abort_id,
      input completion_pop,
      output submit_accept,
      output abort_done,
      output abort_found,
      output completion_push,
      output completion,
      output completion_level,
      output slots_used,
      output ingest_busy
  );

  modport monitor(
      input submit_valid,
      input submit_image,
      input abort_valid,
      input abort_id,
      input completion_pop,
      input submit_accept,
      input abort_done,
      input abort_found,
      input completion_push,
      input completion,
      input completion_level,
      input slots_used,
      input ingest_busy
  );

endinterface
