// Ingest fault event queue

module pmd_ingest_fault #(
    parameter int unsigned SOURCES = 6,
    parameter int unsigned DEPTH   = 8
) (
    input logic clk,
    input logic rst_n,

    input  pmd_pkg::fault_event_t push[SOURCES],
    output logic                  room,

    pmd_fault_if.source fault
);

  import pmd_pkg::*;

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  fault_event_t               staged  [SOURCES];
  fault_event_t               entries [  DEPTH];
  logic         [INDEX_W-1:0] head;
  logic         [INDEX_W-1:0] tail;
  logic         [COUNT_W-1:0] count;
  logic         [INDEX_W-1:0] position[SOURCES];
  logic         [COUNT_W-1:0] pushes;
  logic                       pop;

  // Register events to keep the producers' decisions off the packing logic
  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n) begin
        staged[s].valid <= 1'b0;
      end else begin
        staged[s].valid <= push[s].valid;
      end
      staged[s].code        <= push[s].code;
      staged[s].job_id      <= push[s].job_id;
      staged[s].group_index <= push[s].group_index;
    end
  end

  // Pack staged events behind the tail, lowest source first
  always_comb begin
    pushes = '0;
    for (int s = 0; s < SOURCES; s++) begin
      position[s] = tail + INDEX_W'(pushes);
      pushes = pushes + COUNT_W'(staged[s].valid);
    end
  end

  // Producers wait for room for every source, counting the staged events too
  assign room = (COUNT_W'(DEPTH) - count - pushes) >= COUNT_W'(SOURCES);
  assign pop  = count != '0;

  // Store events
  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (staged[s].valid) begin
        entries[position[s]] <= staged[s];
      end
    end
  end

  // Advance pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      tail  <= tail + INDEX_W'(pushes);
      head  <= head + INDEX_W'(pop);
      count <= count + pushes - COUNT_W'(pop);
    end
  end

  // Present the oldest event, one per cycle
  assign fault.valid       = pop;
  assign fault.code        = entries[head].code;
  assign fault.job_id      = entries[head].job_id;
  assign fault.group_index = entries[head].group_index;

endmodule
