// DMA write engine checker

module pmd_dma_write_checker
  import pmd_pkg::*;
#(
    parameter  int unsigned GROUPS  = 4,
    localparam int unsigned GROUP_W = $clog2(GROUPS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    llr_tvalid,
    input logic                    llr_tready,
    input llr_user_t               llr_tuser,
    input logic                    status_valid,
    input logic      [ SLOT_W-1:0] status_slot,
    input logic                    retired_valid,
    input logic      [ SLOT_W-1:0] retired_slot,
    input logic      [  SLOTS-1:0] retired_pending,
    input logic                    open_valid,
    input logic      [GROUP_W-1:0] open_entry,
    input logic                    formed_valid,
    input logic      [GROUP_W-1:0] formed_entry,
    input logic                    issue_valid,
    input logic                    issue_block,
    input logic      [GROUP_W-1:0] issue_entry,
    input logic                    response_valid
);

  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);
  localparam int unsigned ISSUED_DEPTH = 16;
  localparam int unsigned ISSUED_W = $clog2(ISSUED_DEPTH);
  localparam int unsigned COUNT_W = 6;

  typedef struct packed {
    logic               block;
    logic [GROUP_W-1:0] entry;
  } issued_t;

  // Slots of the status beats taken, in group order
  logic    [  SLOT_W-1:0] order_slot          [ ORDER_DEPTH];
  logic    [ ORDER_W-1:0] order_head;
  logic    [ ORDER_W-1:0] order_tail;
  logic    [ COUNT_W-1:0] order_count;
  logic                   status_take;
  logic                   status_take_delayed;

  // Groups per slot between the core's status pulse and the retire pulse
  logic    [ COUNT_W-1:0] slot_awaiting       [       SLOTS];
  logic    [   SLOTS-1:0] expect_pending;

  // LLR bursts per entry between address and response
  issued_t                issued_order        [ISSUED_DEPTH];
  logic    [ISSUED_W-1:0] issued_head;
  logic    [ISSUED_W-1:0] issued_tail;
  logic    [ COUNT_W-1:0] data_in_flight      [      GROUPS];
  logic    [  GROUPS-1:0] entry_formed;
  logic    [  GROUPS-1:0] entry_block_sent;
  issued_t                response_head;

  assign status_take   = llr_tvalid && llr_tready && llr_tuser.status;
  assign response_head = issued_order[issued_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head          <= '0;
      order_tail          <= '0;
      order_count         <= '0;
      status_take_delayed <= 1'b0;
      issued_head         <= '0;
      issued_tail         <= '0;
      entry_formed        <= '0;
      entry_block_sent    <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_awaiting[slot] <= '0;
      end
      for (int entry = 0; entry < GROUPS; entry++) begin
        data_in_flight[entry] <= '0;
      end
    end else begin
      status_take_delayed <= status_take;

      // Queue the status beats in the order they leave the core
      if (status_take) begin
        order_slot[order_tail] <= llr_tuser.slot;
        order_tail             <= order_tail + 1'b1;
      end
      if (retired_valid) begin
        order_head <= order_head + 1'b1;
      end
      order_count <= order_count + COUNT_W'(status_take) - COUNT_W'(retired_valid);

      // Count the groups awaiting retirement per slot
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_awaiting[slot] <= slot_awaiting[slot] +
            COUNT_W'(status_valid && status_slot == SLOT_W'(slot)) -
            COUNT_W'(retired_valid && retired_slot == SLOT_W'(slot));
      end

      // Follow each entry's bursts
      if (open_valid) begin
        entry_formed[open_entry]     <= 1'b0;
        entry_block_sent[open_entry] <= 1'b0;
      end
      if (formed_valid) begin
        entry_formed[formed_entry] <= 1'b1;
      end
      if (issue_valid) begin
        issued_order[issued_tail] <= '{block: issue_block, entry: issue_entry};
        issued_tail               <= issued_tail + 1'b1;
        if (issue_block) begin
          entry_block_sent[issue_entry] <= 1'b1;
        end
      end
      if (response_valid) begin
        issued_head <= issued_head + 1'b1;
      end
      for (int entry = 0; entry < GROUPS; entry++) begin
        data_in_flight[entry] <= data_in_flight[entry] +
            COUNT_W'(issue_valid && !issue_block && issue_entry == GROUP_W'(entry)) -
            COUNT_W'(response_valid && !response_head.block &&
                     response_head.entry == GROUP_W'(entry));
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      expect_pending[slot] = slot_awaiting[slot] != '0 ||
          (status_valid && status_slot == SLOT_W'(slot));
    end
  end

  // Beats are followed by slot, not by group index
  logic unused_group_index;
  assign unused_group_index = ^llr_tuser.group_index;

  default clocking @(posedge clk);
  endclocking

  // The core reports each status beat in the next cycle
  a_status_pulse :
  assert property (disable iff (!rst_n || $time == 0) status_valid == status_take_delayed)
  else $error("group status pulse %0d, status beat taken %0d", status_valid, status_take_delayed);

  // Groups retire in the order their status beats left the core
  a_retire_known :
  assert property (disable iff (!rst_n || $time == 0) retired_valid |-> order_count != '0)
  else $error("retired with no group outstanding");

  a_retire_order :
  assert property (disable iff (!rst_n || $time == 0) retired_valid |-> retired_slot == order_slot[order_head])
  else
    $error("retired slot %0d, oldest group is of slot %0d", retired_slot, order_slot[order_head]);

  a_retire_after_status :
  assert property (disable iff (!rst_n || $time == 0) retired_valid |-> slot_awaiting[retired_slot] != '0)
  else $error("slot %0d retired a group before the core reported it", retired_slot);

  // Pending follows the groups between the two pulses
  a_pending :
  assert property (disable iff (!rst_n || $time == 0) retired_pending == expect_pending)
  else $error("pending %b, expected %b", retired_pending, expect_pending);

  // A status block goes once, after every LLR burst of its group has its response
  a_block_after_data :
  assert property (disable iff (!rst_n || $time == 0) issue_valid && issue_block |->
      entry_formed[issue_entry] && data_in_flight[issue_entry] == '0)
  else $error("status block of entry %0d before its LLR responses", issue_entry);

  a_block_once :
  assert property (disable iff (!rst_n || $time == 0) issue_valid |-> !entry_block_sent[issue_entry])
  else $error("burst of entry %0d after its status block", issue_entry);

  a_response_known :
  assert property (disable iff (!rst_n || $time == 0) response_valid |-> issued_head != issued_tail)
  else $error("response matched to no burst");

  c_retire_same_slot_pending :
  cover property (disable iff (!rst_n || $time == 0) retired_valid && retired_pending[retired_slot]);

endmodule
