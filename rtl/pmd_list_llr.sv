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
    pmd_grp_info_if.sink   info,
    pmd_llr_if.source      out
);

  localparam int unsigned DEPTH = 2 * NT_MAX;
  localparam int unsigned LEVEL_W = $clog2(PAM_MAX);
  localparam int unsigned LLRS = NT_MAX * Q_MAX;
  localparam int unsigned CHUNK = LLRS / RE_INTERVAL;
  localparam int unsigned CHUNK_W = $clog2(RE_INTERVAL);
  localparam int unsigned DIFF_W = PED_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + RECIP_Z_W;
  localparam int unsigned WIDE_W = PRODUCT_W + LI_W;
  localparam logic signed [LI_W-1:0] LLR_MAX = {1'b0, {(LI_W - 1) {1'b1}}};
  localparam logic signed [LI_W-1:0] LLR_MIN = {1'b1, {(LI_W - 1) {1'b0}}};

  localparam int unsigned STORE_W = RECIP_Z_W + SCALE_SHIFT_W + 4 * PAM_MAX + 4 * Q_MAX;

  // Group settings per context
  logic        [              3:0]              ctx_layers      [  CTX];
  mod_e                                         ctx_modulation  [  CTX];
  logic        [      STORE_W-1:0]              store_write;
  logic        [      STORE_W-1:0]              store_read;
  logic        [    RECIP_Z_W-1:0]              read_scale;
  logic signed [SCALE_SHIFT_W-1:0]              read_shift;
  logic        [      PAM_MAX-1:0][        3:0] read_axis_label;
  logic        [        Q_MAX-1:0][        3:0] read_bit_map;

  // Lane settings and candidate stage
  re_tag_t                                      lane_tag        [LANES];
  logic        [              3:0]              lane_layers     [LANES];
  logic        [              2:0]              lane_bits       [LANES];
  logic        [    RECIP_Z_W-1:0]              lane_scale      [LANES];
  logic signed [SCALE_SHIFT_W-1:0]              lane_shift      [LANES];
  logic        [      PAM_MAX-1:0][        3:0] lane_axis_label [LANES];
  logic        [        Q_MAX-1:0][        3:0] lane_bit_map    [LANES];

  logic                                         slot_start      [LANES];
  logic                                         slot_last       [LANES];
  logic                                         slot_valid      [LANES];
  logic        [        PED_W-1:0]              slot_ped        [LANES];
  logic        [        DEPTH-1:0][LEVEL_W-1:0] slot_path       [LANES];

  // Running minima per lane
  logic        [        PED_W-1:0]              best0           [LANES] [NT_MAX][Q_MAX];
  logic        [        PED_W-1:0]              best1           [LANES] [NT_MAX][Q_MAX];
  logic                                         seen0           [LANES] [NT_MAX][Q_MAX];
  logic                                         seen1           [LANES] [NT_MAX][Q_MAX];
  logic                                         bit_value       [LANES] [NT_MAX][Q_MAX];
  logic        [        PED_W-1:0]              next0           [LANES] [NT_MAX][Q_MAX];
  logic        [        PED_W-1:0]              next1           [LANES] [NT_MAX][Q_MAX];
  logic                                         next_seen0      [LANES] [NT_MAX][Q_MAX];
  logic                                         next_seen1      [LANES] [NT_MAX][Q_MAX];

  // Final minima of one RE
  logic                                         final_valid;
  logic        [        PED_W-1:0]              final0          [ LLRS];
  logic        [        PED_W-1:0]              final1          [ LLRS];
  logic                                         final_seen0     [ LLRS];
  logic                                         final_seen1     [ LLRS];
  logic                                         final_used      [ LLRS];
  re_tag_t                                      final_tag;
  logic        [    RECIP_Z_W-1:0]              final_scale;
  logic signed [SCALE_SHIFT_W-1:0]              final_shift;

  // Chunked scaling
  logic                                         any_last;
  logic                                         chunk_run;
  logic        [      CHUNK_W-1:0]              chunk;
  logic        [      CHUNK_W-1:0]              chunk_index;
  logic        [        PED_W-1:0]              chunk0          [CHUNK];
  logic        [        PED_W-1:0]              chunk1          [CHUNK];
  logic                                         chunk_seen0     [CHUNK];
  logic                                         chunk_seen1     [CHUNK];
  logic                                         chunk_used      [CHUNK];
  logic signed [       DIFF_W-1:0]              difference      [CHUNK];
  logic                                         product_valid;
  logic                                         product_last;
  logic        [      CHUNK_W-1:0]              product_chunk;
  re_tag_t                                      product_tag;
  logic signed [SCALE_SHIFT_W-1:0]              product_shift;
  logic signed [    PRODUCT_W-1:0]              product         [CHUNK];
  logic                                         product_both    [CHUNK];
  logic                                         product_zero    [CHUNK];
  logic                                         product_used    [CHUNK];

  // Signed shift with rounding, saturated to the internal LLR word
  function automatic logic signed [LI_W-1:0] scale_round(logic signed [PRODUCT_W-1:0] value,
                                                         logic signed [SCALE_SHIFT_W-1:0] shift);
    logic signed [    PRODUCT_W-1:0] quotient;
    logic signed [       WIDE_W-1:0] wide;
    logic        [SCALE_SHIFT_W-1:0] left;
    if (shift >= 0) begin
      if (shift == 0) begin
        wide = WIDE_W'(value);
      end else begin
        quotient = value >>> (shift - 1);
        wide = WIDE_W'((WIDE_W'(quotient) + 1) >>> 1);
      end
    end else begin
      left = SCALE_SHIFT_W'(-shift);
      if (value == '0) begin
        wide = '0;
      end else if (left >= SCALE_SHIFT_W'(LI_W)) begin
        wide = value[PRODUCT_W-1] ? WIDE_W'(LLR_MIN) : WIDE_W'(LLR_MAX);
      end else begin
        wide = WIDE_W'(value) <<< left;
      end
    end
    if (wide > WIDE_W'(LLR_MAX)) begin
      return LLR_MAX;
    end else if (wide < WIDE_W'(LLR_MIN)) begin
      return LLR_MIN;
    end
    return LI_W'(wide);
  endfunction

  // Keep each context's group settings
  always_ff @(posedge clk) begin
    if (info.valid) begin
      ctx_layers[info.ctx]     <= info.layers;
      ctx_modulation[info.ctx] <= info.modulation;
    end
  end

  assign store_write = {param.scale[0], param.scale_shift[0], param.axis_label, param.bit_map};

  // Read the scale and labels while the header is on its way
  pmd_ram_1r1w #(
      .DEPTH(CTX),
      .WIDTH(STORE_W)
  ) u_label_store (
      .clk          (clk),
      .write_enable (param.valid),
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
        lane_layers[lane]     <= ctx_layers[in.hdr_tag.ctx];
        lane_bits[lane]       <= 3'(bits_per_symbol(ctx_modulation[in.hdr_tag.ctx]));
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

  // Multiply the PED differences by the scale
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

  always_ff @(posedge clk) begin
    for (int n = 0; n < CHUNK; n++) begin
      product[n] <= difference[n] * $signed({1'b0, final_scale});
      product_both[n] <= chunk_seen0[n] && chunk_seen1[n];
      product_zero[n] <= chunk_seen0[n];
      product_used[n] <= chunk_used[n];
    end
    product_chunk <= chunk_index;
    product_last  <= chunk_index == CHUNK_W'(RE_INTERVAL - 1);
    product_tag   <= final_tag;
    product_shift <= final_shift;
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= final_valid || chunk_run;
    end
  end

  // Round, saturate and place each LLR
  always_ff @(posedge clk) begin
    for (int f = 0; f < LLRS; f++) begin
      if (product_valid && product_chunk == CHUNK_W'(f / CHUNK)) begin
        if (!product_used[f%CHUNK]) begin
          out.llr[f/Q_MAX][f%Q_MAX]     <= '0;
          out.missing[f/Q_MAX][f%Q_MAX] <= 1'b0;
        end else if (product_both[f%CHUNK]) begin
          out.llr[f/Q_MAX][f%Q_MAX]     <= scale_round(product[f%CHUNK], product_shift);
          out.missing[f/Q_MAX][f%Q_MAX] <= 1'b0;
        end else begin
          out.llr[f/Q_MAX][f%Q_MAX]     <= product_zero[f%CHUNK] ? LI_W'(1) : '1;
          out.missing[f/Q_MAX][f%Q_MAX] <= 1'b1;
        end
      end
    end
    if (product_valid && product_last) begin
      out.tag <= product_tag;
    end
    if (!rst_n) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= product_valid && product_last;
    end
  end

endmodule
