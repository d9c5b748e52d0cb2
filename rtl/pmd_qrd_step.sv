// QRD column step

module pmd_qrd_step
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned STEP = 0,
    parameter int unsigned GROUP_SLOTS = 16,
    localparam int unsigned GROUP_SLOT_W = $clog2(GROUP_SLOTS),
    localparam int unsigned COLUMNS = NT_MAX + NR,
    localparam int unsigned COLUMN_W = $clog2(COLUMNS),
    localparam int unsigned LAYER_W = $clog2(NT_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                    start_valid,
    input logic [GROUP_SLOT_W-1:0] start_slot,
    input logic [             3:0] start_layers,
    input logic [ EXTENSION_W-1:0] start_extension,
    input logic [      NT_MAX-1:0] start_taken,
    input logic [      NORM_W-1:0] start_norm     [NT_MAX],

    output logic                           fetch_valid,
    output logic        [GROUP_SLOT_W-1:0] fetch_slot,
    output logic        [    COLUMN_W-1:0] fetch_column,
    input  logic signed [   QR_WORK_W-1:0] fetch_re    [NR],
    input  logic signed [   QR_WORK_W-1:0] fetch_im    [NR],

    output logic                    next_valid,
    output logic [GROUP_SLOT_W-1:0] next_slot,
    output logic [             3:0] next_layers,
    output logic [ EXTENSION_W-1:0] next_extension,
    output logic [      NT_MAX-1:0] next_taken,
    output logic [      NORM_W-1:0] next_norm     [NT_MAX],

    input  logic                           serve_valid,
    input  logic        [GROUP_SLOT_W-1:0] serve_slot,
    input  logic        [    COLUMN_W-1:0] serve_column,
    output logic signed [   QR_WORK_W-1:0] serve_re    [NR],
    output logic signed [   QR_WORK_W-1:0] serve_im    [NR],

    output logic                           row_valid,
    output logic        [GROUP_SLOT_W-1:0] row_slot,
    output logic                           row_rank_deficient,
    input  logic                           row_read,
    input  logic        [GROUP_SLOT_W-1:0] row_read_slot,
    output logic        [     LAYER_W-1:0] row_perm,
    output logic signed [        QR_W-1:0] row_r_re          [NT_MAX],
    output logic signed [        QR_W-1:0] row_r_im          [NT_MAX],
    output logic signed [        QR_W-1:0] row_q_re          [    NR],
    output logic signed [        QR_W-1:0] row_q_im          [    NR]
);

  // Schedule, in cycles from a group's start
  localparam int unsigned ROWS = NR + 1;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned INTERVAL = COLUMNS * ROWS;
  localparam int unsigned TREE_LEVELS = $clog2(NR) + 1;
  localparam int unsigned LANE_LATENCY = CORDIC_ITER + 3;
  localparam int unsigned LEVEL_LATENCY = LANE_LATENCY + 2;
  localparam int unsigned PIVOT_LATENCY = $clog2(NT_MAX) + 1;
  localparam int unsigned FINAL_LATENCY = LEVEL_LATENCY * (TREE_LEVELS + 1) + NR - 1;
  localparam int unsigned NEXT_LATENCY = PIVOT_LATENCY + (NT_MAX - 1) * ROWS + FINAL_LATENCY + 3;
  localparam int unsigned ROW_LATENCY = PIVOT_LATENCY + (COLUMNS - 1) * ROWS + FINAL_LATENCY + 1;

  // Storage depths in groups, from the schedule
  localparam int unsigned RING_DEPTH = 2 ** $clog2(ROW_LATENCY / INTERVAL + 1);
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned BUFFER_SPAN = NEXT_LATENCY + (NT_MAX - 1) * ROWS - 2 * LEVEL_LATENCY - 1;
  localparam int unsigned BUFFER_DEPTH = 2 ** $clog2(BUFFER_SPAN / INTERVAL + 1);
  localparam int unsigned BUFFER_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned TAIL_DEPTH = (LEVEL_LATENCY * (TREE_LEVELS - 1) - 1) / ROWS + 2;
  localparam int unsigned TAIL_W = $clog2(TAIL_DEPTH);

  // Column tag carried through the lanes
  localparam int unsigned TAG_W = GROUP_SLOT_W + COLUMN_W + 2;
  localparam int unsigned ENTRY_W = 2 * QR_WORK_W;
  localparam int unsigned Q_INDEX_W = $clog2(NR);
  localparam int unsigned ROW_DATA_W = LAYER_W + 2 * QR_W * (NT_MAX + NR);

  typedef struct packed {
    logic [GROUP_SLOT_W-1:0] slot;
    logic [COLUMN_W-1:0]     column;
    logic                    layer_last;
    logic                    column_last;
  } column_tag_t;

  typedef struct packed {
    logic [3:0]             layers;
    logic [EXTENSION_W-1:0] extension;
    logic [NT_MAX-1:0]      taken;
    logic [LAYER_W-1:0]     pivot;
  } group_t;

  typedef struct packed {
    logic [GROUP_SLOT_W-1:0] slot;
    logic [3:0]              layers;
    logic [EXTENSION_W-1:0]  extension;
    logic [NT_MAX-1:0]       taken;
  } start_t;

  logic        [      NT_MAX-1:0] eligible;
  start_t                         start_info;
  logic                           pivot_valid;
  logic        [     LAYER_W-1:0] pivot_index;
  start_t                         pivot_info;
  logic        [     LAYER_W-1:0] below_count;

  group_t                         group_ring         [   RING_DEPTH];

  logic                           sequence_active;
  logic        [    COLUMN_W-1:0] sequence_count;
  logic        [       ROW_W-1:0] sequence_row;
  logic        [GROUP_SLOT_W-1:0] sequence_slot;
  logic        [     LAYER_W-1:0] sequence_pivot;
  logic        [       ROW_W-1:0] sequence_insert;
  logic        [ EXTENSION_W-1:0] sequence_extension;
  logic signed [   QR_WORK_W-1:0] extension_entry;

  logic                           column_load;
  logic                           column_pivot;
  column_tag_t                    column_tag;
  logic signed [   QR_WORK_W-1:0] column_re          [         ROWS];
  logic signed [   QR_WORK_W-1:0] column_im          [         ROWS];

  logic                           phase_valid;
  logic        [       ROW_W-1:0] phase_row;
  logic                           phase_pivot;
  logic signed [   QR_WORK_W-1:0] phase_re;
  logic signed [   QR_WORK_W-1:0] phase_im;
  logic        [       TAG_W-1:0] phase_tag;

  logic signed [   QR_WORK_W-1:0] tail_re            [   TAIL_DEPTH];
  logic signed [   QR_WORK_W-1:0] tail_im            [   TAIL_DEPTH];
  logic        [      TAIL_W-1:0] tail_write;
  logic        [      TAIL_W-1:0] tail_read;

  logic                           survivor_valid     [TREE_LEVELS+1];
  logic        [       ROW_W-1:0] survivor_index     [TREE_LEVELS+1];
  logic                           survivor_pivot     [TREE_LEVELS+1];
  logic signed [   QR_WORK_W-1:0] survivor_re        [TREE_LEVELS+1];
  logic signed [   QR_WORK_W-1:0] survivor_im        [TREE_LEVELS+1];
  logic        [       TAG_W-1:0] survivor_tag       [TREE_LEVELS+1];

  logic                           done_valid         [TREE_LEVELS+1];
  logic        [       ROW_W-1:0] done_pair          [TREE_LEVELS+1];
  logic signed [   QR_WORK_W-1:0] done_re            [TREE_LEVELS+1];
  logic signed [   QR_WORK_W-1:0] done_im            [TREE_LEVELS+1];
  logic        [       TAG_W-1:0] done_tag           [TREE_LEVELS+1];

  logic                           final_valid;
  logic                           final_pivot;
  logic signed [   QR_WORK_W-1:0] final_re;
  logic signed [   QR_WORK_W-1:0] final_im;
  column_tag_t                    final_tag;

  logic signed [        QR_W-1:0] final_out_re;
  logic signed [        QR_W-1:0] final_out_im;
  logic signed [        QR_W-1:0] result_r_re        [       NT_MAX];
  logic signed [        QR_W-1:0] result_r_im        [       NT_MAX];
  logic signed [        QR_W-1:0] result_q_re        [           NR];
  logic signed [        QR_W-1:0] result_q_im        [           NR];
  logic                           result_small;
  logic                           result_write;
  logic        [GROUP_SLOT_W-1:0] result_slot;
  logic                           result_pass;
  logic        [  ROW_DATA_W-1:0] result_data;
  logic        [  ROW_DATA_W-1:0] stored_data;

  // Entries stay below 2^19.1 in magnitude, so the rounded value always fits its word
  function automatic logic signed [QR_W-1:0] round_out(logic signed [QR_WORK_W-1:0] entry);
    logic signed [QR_WORK_W:0] widened;
    widened = (QR_WORK_W + 1)'(entry) + (QR_WORK_W + 1)'(1 << (QR_WORK_FRAC - 1));
    return QR_W'(widened >>> QR_WORK_FRAC);
  endfunction

  function automatic logic [COLUMN_W-1:0] column_at(logic [COLUMN_W-1:0] count,
                                                    logic [LAYER_W-1:0] pivot);
    if (count == 0) begin
      return COLUMN_W'(pivot);
    end else if (count - 1 < COLUMN_W'(pivot)) begin
      return count - 1;
    end
    return count;
  endfunction

  // Choose the pivot among the remaining layers
  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      eligible[layer] = (32'(layer) < 32'(start_layers)) && !start_taken[layer];
    end
  end

  assign start_info = '{
          slot: start_slot,
          layers: start_layers,
          extension: start_extension,
          taken: start_taken
      };

  pmd_qrd_pivot #(
      .NT_MAX(NT_MAX),
      .TAG_W ($bits(start_t))
  ) u_pivot (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (start_valid),
      .in_norm    (start_norm),
      .in_eligible(eligible),
      .in_tag     (start_info),
      .out_valid  (pivot_valid),
      .out_index  (pivot_index),
      .out_tag    (pivot_info)
  );

  // Count the extension rows already placed above the new one
  always_comb begin
    below_count = '0;
    for (int layer = 0; layer < NT_MAX; layer++) begin
      if (pivot_info.taken[layer] && LAYER_W'(layer) < pivot_index) begin
        below_count = below_count + LAYER_W'(1);
      end
    end
  end

  // Keep each group's norms and pivot while its columns are in flight
  always_ff @(posedge clk) begin
    if (pivot_valid) begin
      group_ring[RING_W'(pivot_info.slot)] <= '{
          layers: pivot_info.layers,
          extension: pivot_info.extension,
          taken:
          pivot_info.taken
          | (
          32'(STEP) < 32'(pivot_info.layers) ? NT_MAX'(1) << pivot_index : '0
          ),
          pivot: pivot_index
      };
    end
  end

  // Fetch the pivot column first, then every other column in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequence_active <= 1'b0;
      sequence_count  <= '0;
      sequence_row    <= '0;
    end else if (pivot_valid) begin
      sequence_active <= 1'b1;
      sequence_count  <= '0;
      sequence_row    <= '0;
    end else if (sequence_active) begin
      if (32'(sequence_row) == NR) begin
        sequence_active <= 32'(sequence_count) != COLUMNS - 1;
        sequence_count  <= sequence_count + COLUMN_W'(1);
        sequence_row    <= '0;
      end else begin
        sequence_row <= sequence_row + ROW_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pivot_valid) begin
      sequence_slot    <= pivot_info.slot;
      sequence_pivot   <= pivot_index;
      sequence_insert  <= ROW_W'(NR - STEP) + ROW_W'(below_count);
      sequence_extension <= pivot_info.extension;
    end
  end

  assign fetch_valid  = sequence_active && sequence_row == '0;
  assign fetch_slot   = sequence_slot;
  assign fetch_column = column_at(sequence_count, sequence_pivot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_load <= 1'b0;
    end else begin
      column_load <= fetch_valid;
    end
    column_pivot <= sequence_count == '0;
    column_tag <= '{
        slot: sequence_slot,
        column: fetch_column,
        layer_last: 32'(sequence_count) == NT_MAX - 1,
        column_last: 32'(sequence_count) == COLUMNS - 1
    };
  end

  // Insert the new extension row, sx in the pivot column and zero elsewhere
  assign extension_entry = QR_WORK_W'({1'b0, sequence_extension});

  for (genvar row = 0; row < ROWS; row++) begin : g_insert
    logic signed [QR_WORK_W-1:0] above_re;
    logic signed [QR_WORK_W-1:0] above_im;
    logic signed [QR_WORK_W-1:0] below_re;
    logic signed [QR_WORK_W-1:0] below_im;

    if (row < NR) begin : g_above
      assign above_re = fetch_re[row];
      assign above_im = fetch_im[row];
    end else begin : g_no_above
      assign above_re = '0;
      assign above_im = '0;
    end

    if (row > 0) begin : g_below
      assign below_re = fetch_re[row-1];
      assign below_im = fetch_im[row-1];
    end else begin : g_no_below
      assign below_re = '0;
      assign below_im = '0;
    end

    always_comb begin
      if (ROW_W'(row) < sequence_insert) begin
        column_re[row] = above_re;
        column_im[row] = above_im;
      end else if (ROW_W'(row) == sequence_insert) begin
        column_re[row] = column_pivot ? extension_entry : '0;
        column_im[row] = '0;
      end else begin
        column_re[row] = below_re;
        column_im[row] = below_im;
      end
    end
  end

  pmd_qrd_phase #(
      .NR   (NR),
      .TAG_W(TAG_W)
  ) u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (column_load),
      .load_pivot(column_pivot),
      .load_re   (column_re),
      .load_im   (column_im),
      .load_tag  (column_tag),
      .out_valid (phase_valid),
      .out_row   (phase_row),
      .out_pivot (phase_pivot),
      .out_re    (phase_re),
      .out_im    (phase_im),
      .out_tag   (phase_tag)
  );

  assign survivor_valid[0] = phase_valid && 32'(phase_row) != NR;
  assign survivor_index[0] = phase_row;
  assign survivor_pivot[0] = phase_pivot;
  assign survivor_re[0]    = phase_re;
  assign survivor_im[0]    = phase_im;
  assign survivor_tag[0]   = phase_tag;

  assign done_valid[0] = 1'b0;
  assign done_pair[0]  = '0;
  assign done_re[0]    = '0;
  assign done_im[0]    = '0;
  assign done_tag[0]   = '0;

  // Hold the last active row until the final level pairs it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_write <= '0;
      tail_read  <= '0;
    end else begin
      if (phase_valid && 32'(phase_row) == NR) begin
        tail_write <= 32'(tail_write) == TAIL_DEPTH - 1 ? '0 : tail_write + TAIL_W'(1);
      end
      if (survivor_valid[TREE_LEVELS-1]) begin
        tail_read <= 32'(tail_read) == TAIL_DEPTH - 1 ? '0 : tail_read + TAIL_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_valid && 32'(phase_row) == NR) begin
      tail_re[tail_write] <= phase_re;
      tail_im[tail_write] <= phase_im;
    end
  end

  // Tree levels, the last one taking the held row
  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    localparam bit TAIL = level == TREE_LEVELS;

    pmd_qrd_level #(
        .PAIRS  (TAIL ? 1 : NR >> level),
        .TAIL   (TAIL),
        .TAG_W  (TAG_W),
        .INDEX_W(ROW_W)
    ) u_level (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (survivor_valid[level-1]),
        .in_index  (survivor_index[level-1]),
        .in_pivot  (survivor_pivot[level-1]),
        .in_re     (survivor_re[level-1]),
        .in_im     (survivor_im[level-1]),
        .in_tag    (survivor_tag[level-1]),
        .tail_re   (tail_re[tail_read]),
        .tail_im   (tail_im[tail_read]),
        .out_valid (survivor_valid[level]),
        .out_index (survivor_index[level]),
        .out_pivot (survivor_pivot[level]),
        .out_re    (survivor_re[level]),
        .out_im    (survivor_im[level]),
        .out_tag   (survivor_tag[level]),
        .done_valid(done_valid[level]),
        .done_pair (done_pair[level]),
        .done_re   (done_re[level]),
        .done_im   (done_im[level]),
        .done_tag  (done_tag[level])
    );
  end

  assign final_valid = survivor_valid[TREE_LEVELS];
  assign final_pivot = survivor_pivot[TREE_LEVELS];
  assign final_re    = survivor_re[TREE_LEVELS];
  assign final_im    = survivor_im[TREE_LEVELS];
  assign final_tag   = survivor_tag[TREE_LEVELS];

  // Round the working entries to the output words
  assign final_out_re = round_out(final_re);
  assign final_out_im = round_out(final_im);

  // Collect row STEP of R, by original layer, and of Q1H
  always_ff @(posedge clk) begin
    if (final_valid) begin
      if (32'(final_tag.column) < NT_MAX) begin
        result_r_re[LAYER_W'(final_tag.column)] <= final_out_re;
        result_r_im[LAYER_W'(final_tag.column)] <= final_out_im;
      end else begin
        result_q_re[Q_INDEX_W'(final_tag.column-COLUMN_W'(NT_MAX))] <= final_out_re;
        result_q_im[Q_INDEX_W'(final_tag.column-COLUMN_W'(NT_MAX))] <= final_out_im;
      end
      if (final_pivot) begin
        result_small <= final_out_re < $signed(QR_W'(RANK_THRESHOLD));
      end
    end
    result_slot <= final_tag.slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_write <= 1'b0;
    end else begin
      result_write <= final_valid && final_tag.column_last;
    end
  end

  // A step at or beyond the group's layers passes it through
  assign result_pass = 32'(STEP) >= 32'(group_ring[RING_W'(result_slot)].layers);

  always_comb begin
    result_data = '0;
    result_data[ROW_DATA_W-1-:LAYER_W] = result_pass ? LAYER_W'(STEP)
                                                        : group_ring[RING_W'(result_slot)].pivot;
    if (!result_pass) begin
      for (int layer = 0; layer < NT_MAX; layer++) begin
        result_data[(2*layer+0)*QR_W+:QR_W] = result_r_re[layer];
        result_data[(2*layer+1)*QR_W+:QR_W] = result_r_im[layer];
      end
      for (int q = 0; q < NR; q++) begin
        result_data[(2*(NT_MAX+q)+0)*QR_W+:QR_W] = result_q_re[q];
        result_data[(2*(NT_MAX+q)+1)*QR_W+:QR_W] = result_q_im[q];
      end
    end
  end

  pmd_ram_1r1w #(
      .DEPTH(GROUP_SLOTS),
      .WIDTH(ROW_DATA_W)
  ) u_rows (
      .clk          (clk),
      .write_enable (result_write),
      .write_address(result_slot),
      .write_data   (result_data),
      .read_enable  (row_read),
      .read_address (row_read_slot),
      .read_data    (stored_data)
  );

  assign row_valid          = result_write;
  assign row_slot           = result_slot;
  assign row_rank_deficient = result_small && !result_pass;

  assign row_perm           = stored_data[ROW_DATA_W-1-:LAYER_W];
  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      row_r_re[layer] = stored_data[(2*layer+0)*QR_W+:QR_W];
      row_r_im[layer] = stored_data[(2*layer+1)*QR_W+:QR_W];
    end
    for (int q = 0; q < NR; q++) begin
      row_q_re[q] = stored_data[(2*(NT_MAX+q)+0)*QR_W+:QR_W];
      row_q_im[q] = stored_data[(2*(NT_MAX+q)+1)*QR_W+:QR_W];
    end
  end

  if (STEP + 1 < NT_MAX) begin : g_handover
    logic                    square_valid;
    logic                    square_last;
    logic [     LAYER_W-1:0] square_layer;
    logic [GROUP_SLOT_W-1:0] square_slot;
    logic [ 2*QR_WORK_W-1:0] square_re;
    logic [ 2*QR_WORK_W-1:0] square_im;
    logic                    energy_valid;
    logic                    energy_last;
    logic [     LAYER_W-1:0] energy_layer;
    logic [GROUP_SLOT_W-1:0] energy_slot;
    logic [   2*QR_WORK_W:0] energy;
    logic [      NORM_W-1:0] energy_norm;
    logic [      NORM_W-1:0] norm_ring         [RING_DEPTH][NT_MAX];
    logic                    unused_serve_slot;

    // Keep each group's norms until its columns are downdated
    always_ff @(posedge clk) begin
      if (start_valid) begin
        norm_ring[RING_W'(start_slot)] <= start_norm;
      end
    end

    // Downdate the norm of every layer column by its entry in row STEP
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        square_valid <= 1'b0;
        energy_valid <= 1'b0;
      end else begin
        square_valid <= final_valid && 32'(final_tag.column) < NT_MAX;
        energy_valid <= square_valid;
      end
      square_last  <= final_tag.layer_last;
      square_layer <= LAYER_W'(final_tag.column);
      square_slot  <= final_tag.slot;
      square_re    <= (2 * QR_WORK_W)'(final_re * final_re);
      square_im    <= (2 * QR_WORK_W)'(final_im * final_im);

      energy_last  <= square_last;
      energy_layer <= square_layer;
      energy_slot  <= square_slot;
      energy       <= (2 * QR_WORK_W + 1)'(square_re) + (2 * QR_WORK_W + 1)'(square_im);
      energy_norm  <= norm_ring[RING_W'(square_slot)][square_layer];
    end

    always_ff @(posedge clk) begin
      if (energy_valid) begin
        next_norm[energy_layer] <= energy < (2 * QR_WORK_W + 1)'(energy_norm) ?
            energy_norm - NORM_W'(energy) : '0;
      end
      next_slot    <= energy_slot;
      next_layers  <= group_ring[RING_W'(energy_slot)].layers;
      next_extension <= group_ring[RING_W'(energy_slot)].extension;
      next_taken   <= group_ring[RING_W'(energy_slot)].taken;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_valid <= 1'b0;
      end else begin
        next_valid <= energy_valid && energy_last;
      end
    end

    assign unused_serve_slot = ^(serve_slot >> BUFFER_W);

    // Columns of the active rows left for the next step
    for (genvar row = 0; row < NR; row++) begin : g_buffer
      localparam int unsigned POSITION = row + 1;
      localparam int unsigned LEVEL = $clog2(POSITION & -POSITION) + 1;
      localparam int unsigned PAIR = POSITION >> LEVEL;

      logic        [ENTRY_W-1:0] stored;
      column_tag_t               tag;
      logic                      unused_flags;

      assign tag = done_tag[LEVEL];
      assign unused_flags = tag.layer_last ^ tag.column_last;

      pmd_ram_1r1w #(
          .DEPTH(BUFFER_DEPTH * COLUMNS),
          .WIDTH(ENTRY_W)
      ) u_buffer (
          .clk          (clk),
          .write_enable (done_valid[LEVEL] && 32'(done_pair[LEVEL]) == PAIR),
          .write_address({BUFFER_W'(tag.slot), tag.column}),
          .write_data   ({done_re[LEVEL], done_im[LEVEL]}),
          .read_enable  (serve_valid),
          .read_address ({BUFFER_W'(serve_slot), serve_column}),
          .read_data    (stored)
      );

      assign serve_re[row] = stored[ENTRY_W-1-:QR_WORK_W];
      assign serve_im[row] = stored[QR_WORK_W-1:0];
    end
  end else begin : g_last
    logic unused_last;

    // The last step hands nothing on
    always_comb begin
      unused_last = serve_valid ^ (^serve_slot) ^ (^serve_column) ^ final_tag.layer_last;
      for (int layer = 0; layer < NT_MAX; layer++) begin
        unused_last ^= ^start_norm[layer];
      end
      for (int slot = 0; slot < RING_DEPTH; slot++) begin
        unused_last ^= (^group_ring[slot].extension) ^ (^group_ring[slot].taken);
      end
      for (int level = 1; level <= TREE_LEVELS; level++) begin
        unused_last ^= done_valid[level] ^ (^done_pair[level]) ^ (^done_re[level])
            ^ (^done_im[level]) ^ (^done_tag[level]);
      end
    end

    assign next_valid   = 1'b0;
    assign next_slot    = '0;
    assign next_layers  = '0;
    assign next_extension = '0;
    assign next_taken   = '0;
    always_comb begin
      for (int layer = 0; layer < NT_MAX; layer++) begin
        next_norm[layer] = '0;
      end
      for (int row = 0; row < NR; row++) begin
        serve_re[row] = '0;
        serve_im[row] = '0;
      end
    end
  end

endmodule
