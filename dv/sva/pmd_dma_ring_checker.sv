// DMA ring fetch checker

module pmd_dma_ring_checker
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    ar_valid,
    input logic                    beat_take,
    input logic                    submit_valid,
    input logic                    submit_accept,
    input logic                    halted,
    input logic                    head_clear,
    input logic [RING_INDEX_W-1:0] head,
    input logic                    busy
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // BUSY covers the request, the data beats and a descriptor waiting for a slot
  a_busy_request :
  assert property (ar_valid |-> busy)
  else $error("descriptor read requested while RING_CTRL.BUSY is clear");

  a_busy_data :
  assert property (beat_take |-> busy)
  else $error("descriptor beat taken while RING_CTRL.BUSY is clear");

  a_busy_waiting :
  assert property (submit_valid |-> busy)
  else $error("fetched descriptor waits while RING_CTRL.BUSY is clear");

  a_busy_ends :
  assert property ($fell(busy) |-> $past(submit_accept) || halted)
  else $error("RING_CTRL.BUSY fell without an entry or a halt");

  // RING_HEAD moves only by an entry or a base or size write
  a_head_clear :
  assert property (head_clear |=> head == '0)
  else $error("RING_HEAD not zero after a base or size write");

  a_head_moves :
  assert property (##1 head != $past(head) |-> $past(submit_accept) || $past(head_clear))
  else $error("RING_HEAD changed without an entry or a clear");

  c_busy_waiting :
  cover property (submit_valid && !submit_accept);

endmodule
