// List max-log LLR unit

module pmd_list_llr
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned RE_INTERVAL = RE_INTERVAL_HS,
    localparam int unsigned LANES = K_FAST_MAX / RE_INTERVAL
) (
    input logic clk,
    input logic rst_n,

    pmd_kbest_list_if.sink in,
    pmd_grp_param_if.sink  param,
    pmd_llr_if.source      out
);

  localparam int unsigned DEPTH = 2 * NT_MAX;
  localparam int unsigned LEVEL_W = $clog2(PAM_MAX);
  localparam int unsigned LLRS = NT_MAX * Q_MAX;
  localparam int unsigned CHUNK = LLRS / RE_INTERVAL;
  localparam int unsigned CHUNK_W = $clog2(RE_INTERVAL);
  localparam int unsigned DIFF_W = PED_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + RECIP_Z_W;
  localparam int unsigned RIGHT_MAX = PRODUCT_W + 1;
  localparam int unsigned LEFT_MAX = LI_W;
  localparam int unsigned ROUNDED_W = PRODUCT_W + 2;
  localparam int unsigned SHIFTED_W = PRODUCT_W + LEFT_MAX;
  localparam int unsigned AMOUNT_W = $clog2(RIGHT_MAX + 1);
  localparam logic signed [SHIFTED_W-1:0] LLR_MAX = SHIFTED_W'((1 << (LI_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] LLR_MIN = -LLR_MAX - 1;

  localparam int unsigned STORE_W = RECIP_Z_W + SCALE_SHIFT_W + 4 * PAM_MAX + 4 * Q_MAX;

  // Group settings per context
  logic        [      STORE_W-1:0]              store_write;
  logic        [      STORE_W-1:0]              store_read;
  logic        [    RECIP_Z_W-1:0]              read_scale;
  logic signed [SCALE_SHIFT_W-1:0]              read_shift;
  logic        [      PAM_MAX-1:0][        3:0] read_axis_label;
  logic        [        Q_MAX-1:0][        3:0] read_bit_map;

  // Lane settings and candidate stage
  re_tag_t                                      lane_tag         [LANES];
  logic        [              3:0]              lane_layers      [LANES];
  logic        [              2:0]              lane_bits        [LANES];
  logic        [    RECIP_Z_W-1:0]              lane_scale       [LANES];
  logic signed [SCALE_SHIFT_W-1:0]              lane_shift       [LANES];
  logic        [      PAM_MAX-1:0][        3:0] lane_axis_label  [LANES];
  logic        [        Q_MAX-1:0][        3:0] lane_bit_map     [LANES];

  logic                                         slot_start       [LANES];
  logic                                         slot_last        [LANES];
  logic                                         slot_valid       [LANES];
  logic        [        PED_W-1:0]              slot_ped         [LANES];
  logic        [        DEPTH-1:0][LEVEL_W-1:0] slot_path        [LANES];

  // Running minima per lane
  logic        [        PED_W-1:0]              best0            [LANES] [NT_MAX][Q_MAX];
  logic        [        PED_W-1:0]              best1            [LANES] [NT_MAX][Q_MAX];
  logic                                         seen0            [LANES] [NT_MAX][Q_MAX];
  logic                                         seen1            [LANES] [NT_MAX][Q_MAX];
  logic                                         bit_value        [LANES] [NT_MAX][Q_MAX];
  logic        [        PED_W-1:0]              next0            [LANES] [NT_MAX][Q_MAX];
  logic        [        PED_W-1:0]              next1            [LANES] [NT_MAX][Q_MAX];
  logic                                         next_seen0       [LANES] [NT_MAX][Q_MAX];
  logic                                         next_seen1       [LANES] [NT_MAX][Q_MAX];

  // Final minima of one RE
  logic                                         final_valid;
  logic        [        PED_W-1:0]              final0           [ LLRS];
  logic        [        PED_W-1:0]              final1           [ LLRS];
  logic                                         final_seen0      [ LLRS];
  logic                                         final_seen1      [ LLRS];
  logic                                         final_used       [ LLRS];
  re_tag_t                                      final_tag;
  logic        [    RECIP_Z_W-1:0]              final_scale;
  logic signed [SCALE_SHIFT_W-1:0]              final_shift;

  // Chunked scaling
  logic                                         any_last;
  logic                                         chunk_run;
  logic        [      CHUNK_W-1:0]              chunk;
  logic        [      CHUNK_W-1:0]              chunk_index;
  logic        [        PED_W-1:0]              chunk0           [CHUNK];
  logic        [        PED_W-1:0]              chunk1           [CHUNK];
  logic                                         chunk_seen0      [CHUNK];
  logic                                         chunk_seen1      [CHUNK];
  logic                                         chunk_used       [CHUNK];
  logic signed [       DIFF_W-1:0]              difference       [CHUNK];

  // Selected chunk
  logic                                         select_valid;
  logic                                         select_last;
  logic        [      CHUNK_W-1:0]              select_chunk;
  re_tag_t                                      select_tag;
  logic        [    RECIP_Z_W-1:0]              select_scale;
  logic signed [SCALE_SHIFT_W-1:0]              select_shift;
  logic signed [       DIFF_W-1:0]              select_difference[CHUNK];
  logic                                         select_both      [CHUNK];
  logic                                         select_zero      [CHUNK];
  logic                                         select_used      [CHUNK];

  // Scaled chunk and shift decode
  logic                                         shift_left;
  logic        [     AMOUNT_W-1:0]              shift_amount;
  logic signed [    ROUNDED_W-1:0]              shift_half;
  logic                                         product_valid;
  logic                                         product_last;
  logic        [      CHUNK_W-1:0]              product_chunk;
  re_tag_t                                      product_tag;
  logic                                         product_left;
  logic        [     AMOUNT_W-1:0]              product_amount;
  logic signed [    ROUNDED_W-1:0]              product_half;
  logic signed [    PRODUCT_W-1:0]              product          [CHUNK];
  logic                                         product_both     [CHUNK];
  logic                                         product_zero     [CHUNK];
  logic                                         product_used     [CHUNK];

  // Rounded chunk
  logic                                         round_valid;
  logic                                         round_last;
  logic        [      CHUNK_W-1:0]              round_chunk;
  re_tag_t                                      round_tag;
  logic                                         round_left;
  logic        [     AMOUNT_W-1:0]              round_amount;
  logic signed [    ROUNDED_W-1:0]              rounded          [CHUNK];
  logic                                         round_both       [CHUNK];
  logic                                         round_zero       [CHUNK];
  logic                                         round_used       [CHUNK];
  logic signed [         LI_W-1:0]              saturated        [CHUNK];

  assign store_write = {param.scale[0], param.scale_shift[0], param.axis_label, param.bit_map};

  // Read the scale and labels while the header is on its way
  pmd_ram_1r1w #(
      .DEPTH(CTX),
      .WIDTH(STORE_W)
  ) u_label_store (
      .clk          (clk),
      .write_enable (param.store[PARAM_LIST]),
      .write_address(param.ctx),
      .write_data   (store_write),
      .read_enable  (in.next_hdr_valid),
      .read_address (in.next_ctx),
      .read_data    (store_read)
  );

  assign {read_scale, read_shift, read_axis_label, read_bit_map} = store_read;

  // Take the candidates and the settings of each RE's context
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (in.start[lane]) begin
        lane_tag[lane]        <= in.hdr_tag;
        lane_scale[lane]      <= read_scale;
        lane_shift[lane]      <= read_shift;
        lane_axis_label[lane] <= read_axis_label;
        lane_bit_map[lane]    <= read_bit_map;
      end
      slot_ped[lane]  <= in.ped[lane];
      slot_path[lane] <= in.path[lane];
    end
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        slot_start[lane] <= 1'b0;
        slot_last[lane]  <= 1'b0;
        slot_valid[lane] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        slot_start[lane] <= in.start[lane];
        slot_last[lane]  <= in.last[lane];
        slot_valid[lane] <= in.valid[lane];
      end
    end
  end

  // Decode the lane's layers and bits per symbol from its tag
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_layers[lane] = lane_tag[lane].layers;
      lane_bits[lane]   = 3'(bits_per_symbol(lane_tag[lane].modulation));
    end
  end

  // Label each candidate's bits and keep the smallest PED per bit value
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int layer = 0; layer < NT_MAX; layer++) begin
        for (int b = 0; b < Q_MAX; b++) begin
          logic [2:0] entry;
          logic [3:0] label;
          logic       take0;
          logic       take1;
          entry = lane_bit_map[lane][b][2:0];
          label = lane_axis_label[lane][slot_path[lane][2*layer+32'(entry[2])]];
          bit_value[lane][layer][b] = label[entry[1:0]];
          take0 = slot_valid[lane] && !bit_value[lane][layer][b] && (slot_start[lane] ||
              !seen0[lane][layer][b] || slot_ped[lane] < best0[lane][layer][b]);
          take1 = slot_valid[lane] && bit_value[lane][layer][b] && (slot_start[lane] ||
              !seen1[lane][layer][b] || slot_ped[lane] < best1[lane][layer][b]);
          next0[lane][layer][b] = take0 ? slot_ped[lane] : best0[lane][layer][b];
          next1[lane][layer][b] = take1 ? slot_ped[lane] : best1[lane][layer][b];
          next_seen0[lane][layer][b] = take0 || (!slot_start[lane] && seen0[lane][layer][b]);
          next_seen1[lane][layer][b] = take1 || (!slot_start[lane] && seen1[lane][layer][b]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    best0 <= next0;
    best1 <= next1;
    seen0 <= next_seen0;
    seen1 <= next_seen1;
  end

  // Hand the finished RE to the scaling stage
  always_comb begin
    any_last = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      any_last |= slot_last[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (slot_last[lane]) begin
        final_tag   <= lane_tag[lane];
        final_scale <= lane_scale[lane];
        final_shift <= lane_shift[lane];
        for (int layer = 0; layer < NT_MAX; layer++) begin
          for (int b = 0; b < Q_MAX; b++) begin
            final0[layer*Q_MAX+b] <= next0[lane][layer][b];
            final1[layer*Q_MAX+b] <= next1[lane][layer][b];
            final_seen0[layer*Q_MAX+b] <= next_seen0[lane][layer][b];
            final_seen1[layer*Q_MAX+b] <= next_seen1[lane][layer][b];
            final_used[layer*Q_MAX+b]  <= 32'(layer) < 32'(lane_layers[lane]) &&
                32'(b) < 32'(lane_bits[lane]);
          end
        end
      end
    end
    if (!rst_n) begin
      final_valid <= 1'b0;
    end else begin
      final_valid <= any_last;
    end
  end

  // Step through the LLRs a chunk per cycle, chunk 0 with the final minima
  assign chunk_index = final_valid ? '0 : chunk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_run <= 1'b0;
      chunk     <= '0;
    end else if (final_valid) begin
      chunk_run <= 1'b1;
      chunk     <= CHUNK_W'(1);
    end else if (chunk_run) begin
      chunk     <= chunk + 1'b1;
      chunk_run <= chunk != CHUNK_W'(RE_INTERVAL - 1);
    end
  end

  // Select the chunk and take the PED differences
  always_comb begin
    for (int n = 0; n < CHUNK; n++) begin
      chunk0[n]    = '0;
      chunk1[n]    = '0;
      chunk_seen0[n] = 1'b0;
      chunk_seen1[n] = 1'b0;
      chunk_used[n]  = 1'b0;
      for (int c = 0; c < RE_INTERVAL; c++) begin
        if (chunk_index == CHUNK_W'(c)) begin
          chunk0[n]      = final0[c*CHUNK+n];
          chunk1[n]      = final1[c*CHUNK+n];
          chunk_seen0[n] = final_seen0[c*CHUNK+n];
          chunk_seen1[n] = final_seen1[c*CHUNK+n];
          chunk_used[n]  = final_used[c*CHUNK+n];
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < CHUNK; n++) begin
      difference[n] = $signed({1'b0, chunk1[n]}) - $signed({1'b0, chunk0[n]});
    end
  end

  // Register the chunk with its RE's settings
  // The final minima, tag, scale and shift are reloaded at the next RE's
  // boundary, so the later stages read only what this stage carries.
  always_ff @(posedge clk) begin
    for (int n = 0; n < CHUNK; n++) begin
      select_difference[n] <= difference[n];
      select_both[n] <= chunk_seen0[n] && chunk_seen1[n];
      select_zero[n] <= chunk_seen0[n];
      select_used[n] <= chunk_used[n];
    end
    select_chunk <= chunk_index;
    select_last  <= chunk_index == CHUNK_W'(RE_INTERVAL - 1);
    select_tag   <= final_tag;
    select_scale <= final_scale;
    select_shift <= final_shift;
    if (!rst_n) begin
      select_valid <= 1'b0;
    end else begin
      select_valid <= final_valid || chunk_run;
    end
  end

  // Decode the shift and its rounding bit
  // Amounts are clamped where the result no longer changes. A right shift
  // past the product width gives zero, and a left shift by LI_W saturates.
  always_comb begin
    shift_left = select_shift < 0;
    if (shift_left) begin
      shift_amount = (-32'(select_shift) > LEFT_MAX) ? AMOUNT_W'(LEFT_MAX) :
          AMOUNT_W'(-32'(select_shift));
      shift_half = '0;
    end else begin
      shift_amount = (32'(select_shift) > RIGHT_MAX) ? AMOUNT_W'(RIGHT_MAX) :
          AMOUNT_W'(select_shift);
      shift_half = (shift_amount == 0) ? '0 : ROUNDED_W'(1) <<< (shift_amount - 1'b1);
    end
  end

  // Multiply the PED differences by the scale
  always_ff @(posedge clk) begin
    for (int n = 0; n < CHUNK; n++) begin
      product[n] <= select_difference[n] * $signed({1'b0, select_scale});
      product_both[n] <= select_both[n];
      product_zero[n] <= select_zero[n];
      product_used[n] <= select_used[n];
    end
    product_chunk  <= select_chunk;
    product_last   <= select_last;
    product_tag    <= select_tag;
    product_left   <= shift_left;
    product_amount <= shift_amount;
    product_half   <= shift_half;
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= select_valid;
    end
  end

  // Add the rounding bit
  always_ff @(posedge clk) begin
    for (int n = 0; n < CHUNK; n++) begin
      rounded[n] <= ROUNDED_W'(product[n]) + product_half;
      round_both[n] <= product_both[n];
      round_zero[n] <= product_zero[n];
      round_used[n] <= product_used[n];
    end
    round_chunk  <= product_chunk;
    round_last   <= product_last;
    round_tag    <= product_tag;
    round_left   <= product_left;
    round_amount <= product_amount;
    if (!rst_n) begin
      round_valid <= 1'b0;
    end else begin
      round_valid <= product_valid;
    end
  end

  // Shift and saturate to the internal LLR word
  always_comb begin
    logic signed [SHIFTED_W-1:0] shifted;
    for (int n = 0; n < CHUNK; n++) begin
      if (round_left) begin
        shifted = SHIFTED_W'(rounded[n]) <<< round_amount;
      end else begin
        shifted = SHIFTED_W'(rounded[n]) >>> round_amount;
      end
      if (shifted > LLR_MAX) begin
        saturated[n] = LI_W'(LLR_MAX);
      end else if (shifted < LLR_MIN) begin
        saturated[n] = LI_W'(LLR_MIN);
      end else begin
        saturated[n] = LI_W'(shifted);
      end
    end
  end

  // Place each LLR
  always_ff @(posedge clk) begin
    for (int f = 0; f < LLRS; f++) begin
      if (round_valid && round_chunk == CHUNK_W'(f / CHUNK)) begin
        if (!round_used[f%CHUNK]) begin
          out.llr[f/Q_MAX][f%Q_MAX]     <= '0;
          out.missing[f/Q_MAX][f%Q_MAX] <= 1'b0;
        end else if (round_both[f%CHUNK]) begin
          out.llr[f/Q_MAX][f%Q_MAX]     <= saturated[f%CHUNK];
          out.missing[f/Q_MAX][f%Q_MAX] <= 1'b0;
        end else begin
          out.llr[f/Q_MAX][f%Q_MAX]     <= round_zero[f%CHUNK] ? LI_W'(1) : '1;
          out.missing[f/Q_MAX][f%Q_MAX] <= 1'b1;
        end
      end
    end
    if (round_valid && round_last) begin
      out.tag <= round_tag;
    end
    if (!rst_n) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= round_valid && round_last;
    end
  end

endmodule
