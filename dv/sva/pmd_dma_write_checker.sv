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
    input grp_code_e               status_code,
    input logic                    retired_valid,
    input logic      [ SLOT_W-1:0] retired_slot,
    input grp_code_e               retired_code,
    input logic      [  SLOTS-1:0] retired_pending,
    input logic                    open_valid,
    input logic      [GROUP_W-1:0] open_entry,
    input logic                    formed_valid,
    input logic      [GROUP_W-1:0] formed_entry,
    input logic                    issue_valid,
    input logic                    issue_block,
    input logic      [GROUP_W-1:0] issue_entry,
    input logic                    response_valid,
    input logic                    response_error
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

  logic                     reset_seen;
  logic                     checking;

  // Groups in the order they open, from open to retirement
  logic      [ GROUP_W-1:0] order_entry            [ ORDER_DEPTH];
  logic      [  SLOT_W-1:0] order_slot             [ ORDER_DEPTH];
  grp_code_e                order_code             [ ORDER_DEPTH];
  logic      [ ORDER_W-1:0] order_head;
  logic      [ ORDER_W-1:0] order_taken;
  logic      [ ORDER_W-1:0] order_pulsed;
  logic      [ ORDER_W-1:0] order_tail;
  logic      [   ORDER_W:0] order_count;
  logic      [   ORDER_W:0] taken_count;
  logic      [   ORDER_W:0] pulsed_count;
  logic                     status_take;
  logic                     status_take_delayed;
  logic      [ GROUP_W-1:0] head_entry;
  grp_code_e                head_expected_code;
  logic                     head_ready;
  logic                     head_waited;

  // Groups per slot between the core's status pulse and the retire pulse
  logic      [ COUNT_W-1:0] slot_awaiting          [       SLOTS];
  logic      [   SLOTS-1:0] expect_pending;

  // Bursts of each entry between address and response
  issued_t                  issued_order           [ISSUED_DEPTH];
  logic      [ISSUED_W-1:0] issued_head;
  logic      [ISSUED_W-1:0] issued_tail;
  logic      [ COUNT_W-1:0] data_in_flight         [      GROUPS];
  logic      [  GROUPS-1:0] entry_live;
  logic      [  GROUPS-1:0] entry_formed;
  logic      [  GROUPS-1:0] entry_block_sent;
  logic      [  GROUPS-1:0] entry_block_answered;
  logic      [  GROUPS-1:0] entry_error;
  issued_t                  response_head;

  // Check expressions, one per property
  logic                     pulse_ok;
  logic                     open_ok;
  logic                     retire_known_ok;
  logic                     retire_order_ok;
  logic                     retire_after_status_ok;
  logic                     retire_after_block_ok;
  logic                     retire_code_ok;
  logic                     retire_progress_ok;
  logic                     pending_ok;
  logic                     block_after_data_ok;
  logic                     block_once_ok;
  logic                     response_known_ok;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking      = rst_n && reset_seen;
  assign status_take   = llr_tvalid && llr_tready && llr_tuser.status;
  assign response_head = issued_order[issued_head];
  assign head_entry    = order_entry[order_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head           <= '0;
      order_taken          <= '0;
      order_pulsed         <= '0;
      order_tail           <= '0;
      order_count          <= '0;
      taken_count          <= '0;
      pulsed_count         <= '0;
      status_take_delayed  <= 1'b0;
      head_waited          <= 1'b0;
      issued_head          <= '0;
      issued_tail          <= '0;
      entry_live           <= '0;
      entry_formed         <= '0;
      entry_block_sent     <= '0;
      entry_block_answered <= '0;
      entry_error          <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_awaiting[slot] <= '0;
      end
      for (int entry = 0; entry < GROUPS; entry++) begin
        data_in_flight[entry] <= '0;
      end
    end else begin
      status_take_delayed <= status_take;
      head_waited         <= head_ready && !retired_valid;

      // Queue the groups as they open
      if (open_valid) begin
        order_entry[order_tail] <= open_entry;
        order_tail              <= order_tail + 1'b1;
      end

      // Give the status beats and pulses to the groups in the same order
      if (status_take) begin
        order_slot[order_taken] <= llr_tuser.slot;
        order_taken             <= order_taken + 1'b1;
      end
      if (status_valid) begin
        order_code[order_pulsed] <= status_code;
        order_pulsed             <= order_pulsed + 1'b1;
      end
      if (retired_valid) begin
        order_head <= order_head + 1'b1;
      end
      order_count  <= order_count + (ORDER_W + 1)'(open_valid) - (ORDER_W + 1)'(retired_valid);
      taken_count  <= taken_count + (ORDER_W + 1)'(status_take) - (ORDER_W + 1)'(retired_valid);
      pulsed_count <= pulsed_count + (ORDER_W + 1)'(status_valid) - (ORDER_W + 1)'(retired_valid);

      // Count the groups awaiting retirement per slot
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_awaiting[slot] <= slot_awaiting[slot] +
            COUNT_W'(status_valid && status_slot == SLOT_W'(slot)) -
            COUNT_W'(retired_valid && retired_slot == SLOT_W'(slot));
      end

      // Follow each entry from open to retirement
      if (retired_valid) begin
        entry_live[head_entry] <= 1'b0;
      end
      if (open_valid) begin
        entry_live[open_entry]           <= 1'b1;
        entry_formed[open_entry]         <= 1'b0;
        entry_block_sent[open_entry]     <= 1'b0;
        entry_block_answered[open_entry] <= 1'b0;
        entry_error[open_entry]          <= 1'b0;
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
        if (response_head.block) begin
          entry_block_answered[response_head.entry] <= 1'b1;
        end
        if (response_error) begin
          entry_error[response_head.entry] <= 1'b1;
        end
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

  // The oldest group is due once its status block is answered and the core reported it
  assign head_ready = order_count != '0 && pulsed_count != '0 && entry_block_answered[head_entry];
  assign head_expected_code = (entry_error[head_entry] && order_code[order_head] != GRP_ABORTED) ?
      GRP_BUS_ERROR : order_code[order_head];

  assign pulse_ok = status_valid == status_take_delayed;
  // An entry can open again in the cycle of its retire pulse
  assign open_ok = !open_valid ||
      (!entry_live[open_entry] || retired_valid && head_entry == open_entry) &&
      32'(order_count) < ORDER_DEPTH + 32'(retired_valid);
  assign retire_known_ok = !retired_valid || order_count != '0 && taken_count != '0;
  assign retire_order_ok = !retired_valid || retired_slot == order_slot[order_head];
  assign retire_after_status_ok = !retired_valid ||
      pulsed_count != '0 && slot_awaiting[retired_slot] != '0;
  assign retire_after_block_ok = !retired_valid || entry_block_answered[head_entry];
  assign retire_code_ok = !retired_valid || retired_code == head_expected_code;
  assign retire_progress_ok = !head_waited || retired_valid;
  assign pending_ok = retired_pending == expect_pending;
  assign block_after_data_ok = !(issue_valid && issue_block) ||
      entry_formed[issue_entry] && data_in_flight[issue_entry] == '0;
  assign block_once_ok = !issue_valid || !entry_block_sent[issue_entry];
  assign response_known_ok = !response_valid || issued_head != issued_tail;

  // Beats are followed by slot, not by group index
  logic unused_group_index;
  assign unused_group_index = ^llr_tuser.group_index;

  // The core reports each status beat in the next cycle
  a_status_pulse :
  assert property (@(posedge clk) !checking || pulse_ok)
  else $error("group status pulse %0d, status beat taken %0d", status_valid, status_take_delayed);

  // Entries are opened free
  a_open_free :
  assert property (@(posedge clk) !checking || open_ok)
  else $error("entry %0d opened while still in use", open_entry);

  // Groups retire once each, in the order they opened
  a_retire_known :
  assert property (@(posedge clk) !checking || retire_known_ok)
  else $error("retired with no group outstanding");

  a_retire_order :
  assert property (@(posedge clk) !checking || retire_order_ok)
  else
    $error("retired slot %0d, oldest group is of slot %0d", retired_slot, order_slot[order_head]);

  a_retire_after_status :
  assert property (@(posedge clk) !checking || retire_after_status_ok)
  else $error("slot %0d retired a group before the core reported it", retired_slot);

  a_retire_after_block :
  assert property (@(posedge clk) !checking || retire_after_block_ok)
  else $error("entry %0d retired before its status block response", head_entry);

  a_retire_code :
  assert property (@(posedge clk) !checking || retire_code_ok)
  else $error("retired code %0d, expected %0d", retired_code, head_expected_code);

  a_retire_progress :
  assert property (@(posedge clk) !checking || retire_progress_ok)
  else $error("entry %0d answered and reported but not retired", head_entry);

  // Pending follows the groups between the two pulses
  a_pending :
  assert property (@(posedge clk) !checking || pending_ok)
  else $error("pending %b, expected %b", retired_pending, expect_pending);

  // A status block goes once, after every LLR burst of its group has its response
  a_block_after_data :
  assert property (@(posedge clk) !checking || block_after_data_ok)
  else $error("status block of entry %0d before its LLR responses", issue_entry);

  a_block_once :
  assert property (@(posedge clk) !checking || block_once_ok)
  else $error("burst of entry %0d after its status block", issue_entry);

  a_response_known :
  assert property (@(posedge clk) !checking || response_known_ok)
  else $error("response matched to no burst");

  c_retire_same_slot_pending :
  cover property (@(posedge clk) checking && retired_valid && retired_pending[retired_slot]);

  c_retire_bus_error :
  cover property (@(posedge clk) checking && retired_valid && retired_code == GRP_BUS_ERROR);

endmodule
