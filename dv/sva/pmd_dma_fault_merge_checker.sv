// DMA fault merge checker

module pmd_dma_fault_merge_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       ring_valid,
    input logic       read_valid,
    input logic [1:0] read_count,
    input logic [1:0] write_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Ring and data faults both come from read beats, one per cycle
  a_read_side_one :
  assert property (!(ring_valid && read_valid))
  else $error("ring and data faults in one cycle");

  // Neither side's queue overflows
  a_read_queue_bound :
  assert property (read_count <= 2'd2)
  else $error("read-side fault queue overflow");

  a_write_queue_bound :
  assert property (write_count <= 2'd2)
  else $error("write-side fault queue overflow");

  c_both_waiting :
  cover property (read_count != '0 && write_count != '0);

endmodule
