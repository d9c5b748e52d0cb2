// DMA fault merge

module pmd_dma_fault_merge
  import pmd_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          pmd_fault_if.sink   ring,
          pmd_fault_if.sink   read,
          pmd_fault_if.sink   write,
          pmd_fault_if.source merged
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned READ_SIDE = 0;
  localparam int unsigned WRITE_SIDE = 1;

  fault_event_t       incoming   [SIDES];
  fault_event_t       entry      [SIDES] [ENTRIES];
  logic         [1:0] count      [SIDES];
  fault_event_t       front      [SIDES];
  logic               take       [SIDES];
  logic               pick_write;

  // Ring and data faults both come from the R channel, one beat per cycle
  always_comb begin
    incoming[READ_SIDE] = ring.valid ?
    '{valid: 1'b1, code: ring.code, job_id: ring.job_id, group_index: ring.group_index}
    :
    '{valid: read.valid, code: read.code, job_id: read.job_id, group_index: read.group_index};
    incoming[WRITE_SIDE] = '{
        valid: write.valid,
        code: write.code,
        job_id: write.job_id,
        group_index: write.group_index
    };
  end

  // Offer the oldest fault of each side, or the incoming one when none waits
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      front[side] = count[side] != '0 ? entry[side][0] : incoming[side];
    end
  end

  // Send the lower code first, the read side on a tie
  assign pick_write = front[WRITE_SIDE].valid &&
      (!front[READ_SIDE].valid || front[WRITE_SIDE].code < front[READ_SIDE].code);
  assign take[READ_SIDE] = front[READ_SIDE].valid && !pick_write;
  assign take[WRITE_SIDE] = pick_write;

  // Keep the faults that lost, in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int side = 0; side < SIDES; side++) begin
        count[side] <= '0;
      end
    end else begin
      for (int side = 0; side < SIDES; side++) begin
        count[side] <= count[side] + 2'(incoming[side].valid) - 2'(take[side]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      case ({
        take[side] && count[side] != '0, incoming[side].valid
      })
        2'b11: begin
          entry[side][0] <= count[side] == 2'd2 ? entry[side][1] : incoming[side];
          entry[side][1] <= incoming[side];
        end
        2'b10:   entry[side][0] <= entry[side][1];
        2'b01: begin
          if (!take[side]) begin
            entry[side][count[side][0]] <= incoming[side];
          end
        end
        default: ;
      endcase
    end
  end

  // Register the merged fault
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged.valid <= 1'b0;
    end else begin
      merged.valid <= take[READ_SIDE] || take[WRITE_SIDE];
    end
  end

  always_ff @(posedge clk) begin
    if (take[READ_SIDE] || take[WRITE_SIDE]) begin
      merged.code <= pick_write ? front[WRITE_SIDE].code : front[READ_SIDE].code;
      merged.job_id <= pick_write ? front[WRITE_SIDE].job_id : front[READ_SIDE].job_id;
      merged.group_index <= pick_write ? front[WRITE_SIDE].group_index :
          front[READ_SIDE].group_index;
    end
  end

endmodule
