// DMA write FIFO checker

module pmd_dma_write_fifo_checker #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] head,
    input logic [COUNT_W-1:0] count,
    input logic [INDEX_W-1:0] write_index,
    input logic [INDEX_W-1:0] read_index
);

  logic               reset_seen;
  logic               checking;
  logic               reset_last;

  // Words held, oldest first, kept as a shift queue
  logic [  WIDTH-1:0] expected       [DEPTH];
  logic [COUNT_W-1:0] expected_count;
  logic               expected_pop;
  logic [COUNT_W-1:0] push_place;

  // Check expressions, one per property
  logic               push_ok;
  logic               pop_ok;
  logic               count_ok;
  logic               order_ok;
  logic               pointer_ok;
  logic               reset_ok;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  always_ff @(posedge clk) begin
    reset_last <= !rst_n;
  end

  // Follow the pushes and pops
  assign expected_pop = pop && expected_count != '0;
  assign push_place   = expected_count - COUNT_W'(expected_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else begin
      expected_count <= expected_count + COUNT_W'(push && 32'(push_place) < DEPTH) -
          COUNT_W'(expected_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (expected_pop) begin
      for (int place = 0; place + 1 < DEPTH; place++) begin
        expected[place] <= expected[place+1];
      end
    end
    if (push && 32'(push_place) < DEPTH) begin
      expected[INDEX_W'(push_place)] <= push_data;
    end
  end

  assign push_ok = !push || 32'(count) < DEPTH;
  assign pop_ok = !pop || count != '0;
  assign count_ok = count == expected_count;
  assign order_ok = expected_count == '0 || head == expected[0];
  assign pointer_ok = 32'(write_index) == (32'(read_index) + 32'(count)) % DEPTH;
  assign reset_ok = !reset_last || count == '0 && write_index == read_index;

  // No push when full, no pop when empty
  a_push_not_full :
  assert property (@(posedge clk) !checking || push_ok)
  else $error("push with %0d of %0d words held", count, DEPTH);

  a_pop_not_empty :
  assert property (@(posedge clk) !checking || pop_ok)
  else $error("pop with no word held");

  // Count and words follow the pushes and pops
  a_count :
  assert property (@(posedge clk) !checking || count_ok)
  else $error("count %0d, expected %0d", count, expected_count);

  a_order :
  assert property (@(posedge clk) !checking || order_ok)
  else $error("head %h, expected %h", head, expected[0]);

  a_pointers :
  assert property (@(posedge clk) !checking || pointer_ok)
  else $error("write index %0d, read index %0d, count %0d", write_index, read_index, count);

  // Empty in the first cycle out of reset
  a_reset_empty :
  assert property (@(posedge clk) !checking || reset_ok)
  else
    $error(
        "count %0d, write index %0d, read index %0d after reset", count, write_index, read_index
    );

  c_full :
  cover property (@(posedge clk) checking && 32'(count) == DEPTH);

  c_push_pop :
  cover property (@(posedge clk) checking && push && pop);

endmodule
