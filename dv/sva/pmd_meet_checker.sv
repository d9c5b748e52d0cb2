// Requests that meet, seen at the core's interfaces

module pmd_meet_checker
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB slave ports of the core
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic                    pready,

    // Completion FIFO and abort
    input logic            completion_push,
    input logic            completion_pop,
    input logic [SLOT_W:0] completion_level,
    input logic            ingest_abort,

    // Fault sources in capture priority order: queue, ingest, QRD, DMA
    input logic        [3:0] fault_valid,
    input fault_code_e       fault_code [4],

    // Table readers
    input logic select_valid,
    input logic select_ready,
    input logic select_bank,
    input mod_e select_modulation,
    input logic param_valid,
    input logic label_bank,
    input mod_e label_modulation,

    // Context allocation and release. The job and group of an allocation are not used
    // here and are read by the top-level tests.
    input logic                   info_valid,
    input logic [   JOB_ID_W-1:0] info_job_id,
    input logic [GROUP_IDX_W-1:0] info_group_index,
    input logic                   ctx_free
);

  localparam int unsigned HELD_W = $clog2(CTX + 1);
  localparam logic [APB_ADDR_W-1:0] IRQ_CLEAR_ADDR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] COMPLETION_ADDR = 12'h070;

  // Bit of each collision in hit
  localparam int unsigned HIT_PUSH_POP = 0;
  localparam int unsigned HIT_PUSH_EMPTY_READ = 1;
  localparam int unsigned HIT_THRESHOLD_WRITE = 2;
  localparam int unsigned HIT_LABEL_WRITE = 3;
  localparam int unsigned HIT_CAUSE_CLEAR = 4;
  localparam int unsigned HIT_COUNT_WRITE = 5;
  localparam int unsigned HIT_TWO_FAULTS = 6;
  localparam int unsigned HIT_ABORT_CONTEXTS_FULL = 7;
  localparam int unsigned HITS = 8;

  logic              write_access;
  logic              read_access;
  logic              threshold_write;
  logic              label_write;
  logic              cause_clear;
  logic              count_write;
  logic              count_write_hit;
  logic              completion_read;
  logic [HELD_W-1:0] contexts_held;
  logic [  HITS-1:0] hit;
  logic [      15:0] hit_count       [HITS];

  // Decode the completing access
  assign write_access = psel && penable && pready && pwrite;
  assign read_access = psel && penable && pready && !pwrite;
  assign threshold_write = write_access && paddr[11:6] == 6'b0010_00 && pstrb != '0;
  assign label_write = write_access && paddr[11:6] == 6'b0011_00 && pstrb != '0;
  assign cause_clear = write_access && {paddr[11:2], 2'b00} == IRQ_CLEAR_ADDR && pstrb[0] && pwdata[1];
  assign count_write = write_access && paddr[11:6] == 6'b0000_11 && pstrb[1:0] != '0;
  assign completion_read = read_access && {paddr[11:2], 2'b00} == COMPLETION_ADDR;

  always_comb begin
    count_write_hit = 1'b0;
    for (int source = 0; source < 4; source++) begin
      if (fault_valid[source] && count_write && paddr[5:2] == fault_code[source]) begin
        count_write_hit = 1'b1;
      end
    end
  end

  // Count the contexts held from allocation to release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contexts_held <= '0;
    end else begin
      contexts_held <= contexts_held + HELD_W'(info_valid) - HELD_W'(ctx_free);
    end
  end

  // Flag every collision in the cycle it happens
  always_comb begin
    hit = '0;
    hit[HIT_PUSH_POP] = completion_push && completion_pop;
    hit[HIT_PUSH_EMPTY_READ] = completion_push && completion_read && completion_level == '0;
    hit[HIT_THRESHOLD_WRITE] = select_valid && select_ready && threshold_write &&
        paddr[5] == select_bank && paddr[4:3] == select_modulation;
    hit[HIT_LABEL_WRITE] = param_valid && label_write && paddr[5] == label_bank &&
        paddr[4:3] == label_modulation;
    hit[HIT_CAUSE_CLEAR] = fault_valid != '0 && cause_clear;
    hit[HIT_COUNT_WRITE] = count_write_hit;
    hit[HIT_TWO_FAULTS] = $countones(fault_valid) > 1;
    hit[HIT_ABORT_CONTEXTS_FULL] = ingest_abort && contexts_held == HELD_W'(CTX);
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < HITS; index++) begin
      if (!rst_n) begin
        hit_count[index] <= '0;
      end else if (hit[index] && hit_count[index] != '1) begin
        hit_count[index] <= hit_count[index] + 16'd1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Both sides of a push and pop take effect
  a_push_pop_level :
  assert property (completion_push && completion_pop |=> completion_level == $past(
      completion_level
  ))
  else $error("completion push and pop in one cycle changed the level");

  a_push_on_empty_read :
  assert property (completion_push && completion_read && completion_level == '0 |=>
                   completion_level == (SLOT_W + 1)'(1))
  else $error("record pushed during a read of the empty FIFO was lost");

  a_contexts_bound :
  assert property (contexts_held <= HELD_W'(CTX))
  else $error("%0d contexts held", contexts_held);

  c_push_pop :
  cover property (hit[HIT_PUSH_POP]);
  c_push_empty_read :
  cover property (hit[HIT_PUSH_EMPTY_READ]);
  c_threshold_write :
  cover property (hit[HIT_THRESHOLD_WRITE]);
  c_label_write :
  cover property (hit[HIT_LABEL_WRITE]);
  c_cause_clear :
  cover property (hit[HIT_CAUSE_CLEAR]);
  c_count_write :
  cover property (hit[HIT_COUNT_WRITE]);
  c_two_faults :
  cover property (hit[HIT_TWO_FAULTS]);
  c_abort_contexts_full :
  cover property (hit[HIT_ABORT_CONTEXTS_FULL]);

endmodule
