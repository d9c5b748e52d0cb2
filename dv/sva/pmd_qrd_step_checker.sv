// QRD column step checker

module pmd_qrd_step_checker #(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned STEP = 0,
    parameter int unsigned GROUP_SLOTS = 16,
    parameter int unsigned INTERVAL = 40,
    parameter int unsigned TREE_LEVELS = 3,
    parameter int unsigned RING_DEPTH = 4,
    parameter int unsigned BUFFER_DEPTH = 4,
    parameter int unsigned TAIL_DEPTH = 8,
    localparam int unsigned SLOT_W = $clog2(GROUP_SLOTS),
    localparam int unsigned COLUMNS = NT_MAX + NR,
    localparam int unsigned COLUMN_W = $clog2(COLUMNS),
    localparam int unsigned ROW_W = $clog2(NR + 1),
    localparam int unsigned TAG_W = SLOT_W + COLUMN_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic              start_valid,
    input logic [SLOT_W-1:0] start_slot,
    input logic              pivot_valid,
    input logic [SLOT_W-1:0] pivot_slot,

    input logic                sequence_active,
    input logic [COLUMN_W-1:0] sequence_count,
    input logic [   ROW_W-1:0] sequence_row,
    input logic                column_load,

    input logic tail_push,
    input logic tail_pop,

    input logic             done_valid[TREE_LEVELS+1],
    input logic [ROW_W-1:0] done_pair [TREE_LEVELS+1],
    input logic [TAG_W-1:0] done_tag  [TREE_LEVELS+1],

    input logic                                 final_valid,
    input logic        [            SLOT_W-1:0] final_slot,
    input logic        [          COLUMN_W-1:0] final_column,
    input logic signed [pmd_pkg::QR_WORK_W-1:0] final_re,
    input logic signed [pmd_pkg::QR_WORK_W-1:0] final_im,

    input logic                serve_valid,
    input logic [  SLOT_W-1:0] serve_slot,
    input logic [COLUMN_W-1:0] serve_column
);

  localparam int unsigned TAIL_COUNT_W = $clog2(TAIL_DEPTH + 2);
  localparam int unsigned WORK_W = pmd_pkg::QR_WORK_W;
  localparam logic signed [WORK_W-1:0] ROUND_LIMIT =
      WORK_W'((1 << (WORK_W - 1)) - (1 << (pmd_pkg::QR_WORK_FRAC - 1)));

  logic [TAIL_COUNT_W-1:0] tail_count;
  logic [      SLOT_W-1:0] norm_writer    [RING_DEPTH];
  logic [      SLOT_W-1:0] group_writer   [RING_DEPTH];
  logic [  RING_DEPTH-1:0] norm_written;
  logic [  RING_DEPTH-1:0] group_written;
  logic                    final_is_layer;

  assign final_is_layer = 32'(final_column) < NT_MAX;

  // Track the held rows and which group each ring entry belongs to
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_count    <= '0;
      norm_written  <= '0;
      group_written <= '0;
    end else begin
      tail_count <= tail_count + TAIL_COUNT_W'(tail_push) - TAIL_COUNT_W'(tail_pop);
      if (start_valid) begin
        norm_written[32'(start_slot)%RING_DEPTH] <= 1'b1;
      end
      if (pivot_valid) begin
        group_written[32'(pivot_slot)%RING_DEPTH] <= 1'b1;
      end
    end
    if (start_valid) begin
      norm_writer[32'(start_slot)%RING_DEPTH] <= start_slot;
    end
    if (pivot_valid) begin
      group_writer[32'(pivot_slot)%RING_DEPTH] <= pivot_slot;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Groups arrive one interval apart and never cut a column walk short
  a_start_spacing :
  assert property (start_valid |=> !start_valid [* INTERVAL - 1])
  else $error("step %0d: groups closer than %0d cycles", STEP, INTERVAL);

  a_sequence_free :
  assert property (pivot_valid |-> !sequence_active
      || (32'(sequence_row) == NR && 32'(sequence_count) == COLUMNS - 1))
  else $error("step %0d: next group started inside a column walk", STEP);

  a_column_spacing :
  assert property (column_load |=> !column_load [* NR])
  else $error("step %0d: columns loaded closer than %0d cycles", STEP, NR + 1);

  // The held last rows neither overflow nor run dry
  a_tail_pop :
  assert property (tail_pop |-> tail_count != '0)
  else $error("step %0d: final level took a row that was not held", STEP);

  a_tail_depth :
  assert property (32'(tail_count) <= TAIL_DEPTH)
  else $error("step %0d: %0d rows held, room for %0d", STEP, tail_count, TAIL_DEPTH);

  // Ring entries still hold the group whose columns read them
  a_norm_ring :
  assert property (final_valid && final_is_layer && STEP + 1 < NT_MAX
      |-> norm_written[32'(final_slot)%RING_DEPTH]
      && norm_writer[32'(final_slot)%RING_DEPTH] == final_slot)
  else
    $error("step %0d: norms of group slot %0d overwritten before the downdate", STEP, final_slot);

  a_group_ring :
  assert property (final_valid |-> group_written[32'(final_slot)%RING_DEPTH]
      && group_writer[32'(final_slot)%RING_DEPTH] == final_slot)
  else $error("step %0d: pivot of group slot %0d overwritten while in flight", STEP, final_slot);

  // Column entries are read by the group that wrote them
  if (STEP + 1 < NT_MAX) begin : g_buffer
    localparam int unsigned ENTRIES = BUFFER_DEPTH * COLUMNS;

    for (genvar row = 0; row < NR; row++) begin : g_row
      localparam int unsigned POSITION = row + 1;
      localparam int unsigned LEVEL = $clog2(POSITION & -POSITION) + 1;
      localparam int unsigned PAIR = POSITION >> LEVEL;

      logic [SLOT_W-1:0] writer[ENTRIES];
      logic [ENTRIES-1:0] written;
      logic [SLOT_W-1:0] write_slot;
      logic [COLUMN_W-1:0] write_column;
      logic write;

      assign write        = done_valid[LEVEL] && 32'(done_pair[LEVEL]) == PAIR;
      assign write_slot   = done_tag[LEVEL][TAG_W-1-:SLOT_W];
      assign write_column = done_tag[LEVEL][2+:COLUMN_W];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          written <= '0;
        end else if (write) begin
          written[(32'(write_slot)%BUFFER_DEPTH)*COLUMNS+32'(write_column)] <= 1'b1;
        end
        if (write) begin
          writer[(32'(write_slot)%BUFFER_DEPTH)*COLUMNS+32'(write_column)] <= write_slot;
        end
      end

      a_buffer_owner :
      assert property (serve_valid
          |-> written[(32'(serve_slot)%BUFFER_DEPTH)*COLUMNS+32'(serve_column)]
          && writer[(32'(serve_slot)%BUFFER_DEPTH)*COLUMNS+32'(serve_column)] == serve_slot)
      else
        $error(
            "step %0d: row %0d of column %0d read by group slot %0d, written by another",
            STEP,
            row,
            serve_column,
            serve_slot
        );
    end
  end

  // Rounding a finished entry to the output word never wraps
  a_output_range :
  assert property (final_valid |-> final_re < ROUND_LIMIT && final_im < ROUND_LIMIT)
  else $error("step %0d: entry (%0d, %0d) too large for the output word", STEP, final_re, final_im);

  c_tail_full :
  cover property (32'(tail_count) == TAIL_DEPTH - 1);

endmodule
