// LMMSE filter generation

module pmd_rinv_filter
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     skip,
    input  logic signed [RINV_W-1:0] rinv_re[NT_MAX][NT_MAX],
    input  logic signed [RINV_W-1:0] rinv_im[NT_MAX][NT_MAX],
    input  logic signed [  QR_W-1:0] q_re   [NT_MAX][    NR],
    input  logic signed [  QR_W-1:0] q_im   [NT_MAX][    NR],
    output logic                     done,
    output logic signed [   F_W-1:0] f_re   [NT_MAX][    NR],
    output logic signed [   F_W-1:0] f_im   [NT_MAX][    NR]
);

  // Two lanes keep the CPE's 36 row terms times 8 antennas inside its group period
  localparam int unsigned LANES = 2;
  localparam int unsigned SLICES = NR / LANES;
  localparam int unsigned LAYER_W = $clog2(NT_MAX);
  localparam int unsigned SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam int unsigned PRODUCT_W = QR_W + RINV_W;
  localparam int unsigned FILTER_SHIFT = RINV_FRAC + Q_FRAC - W_FRAC;
  localparam logic [LAYER_W-1:0] LAST = LAYER_W'(NT_MAX - 1);
  localparam logic [SLICE_W-1:0] LAST_SLICE = SLICE_W'(SLICES - 1);
  localparam logic signed [RINV_ACC_W-1:0] HALF = RINV_ACC_W'(1) << (FILTER_SHIFT - 1);
  localparam logic signed [RINV_ACC_W-1:0] F_MAX = RINV_ACC_W'((1 << (F_W - 1)) - 1);
  localparam logic signed [RINV_ACC_W-1:0] F_MIN = -RINV_ACC_W'(1 << (F_W - 1));

  // Saturate to the filter word
  function automatic logic signed [F_W-1:0] saturate(logic signed [RINV_ACC_W-1:0] value);
    if (value > F_MAX) begin
      return F_W'(F_MAX);
    end else if (value < F_MIN) begin
      return F_W'(F_MIN);
    end
    return F_W'(value);
  endfunction

  logic signed [RINV_W-1:0] rinv_store_re[NT_MAX][NT_MAX];
  logic signed [RINV_W-1:0] rinv_store_im[NT_MAX][NT_MAX];

  // Sequencer over rows k, antenna slices and terms m
  logic active;
  logic [LAYER_W-1:0] row;
  logic [SLICE_W-1:0] slice;
  logic [LAYER_W-1:0] term;

  // Multiply-accumulate pipeline, one broadcast operand and one per lane
  logic operand_valid;
  logic operand_first;
  logic operand_last;
  logic [LAYER_W-1:0] operand_row;
  logic [SLICE_W-1:0] operand_slice;
  logic signed [RINV_W-1:0] operand_a_re;
  logic signed [RINV_W-1:0] operand_a_im;
  logic signed [QR_W-1:0] operand_b_re[LANES];
  logic signed [QR_W-1:0] operand_b_im[LANES];

  logic product_valid;
  logic product_first;
  logic product_last;
  logic [LAYER_W-1:0] product_row;
  logic [SLICE_W-1:0] product_slice;
  logic signed [PRODUCT_W-1:0] product_rr[LANES];
  logic signed [PRODUCT_W-1:0] product_ii[LANES];
  logic signed [PRODUCT_W-1:0] product_ri[LANES];
  logic signed [PRODUCT_W-1:0] product_ir[LANES];

  logic sum_valid;
  logic sum_first;
  logic sum_last;
  logic [LAYER_W-1:0] sum_row;
  logic [SLICE_W-1:0] sum_slice;
  logic signed [PRODUCT_W:0] sum_re[LANES];
  logic signed [PRODUCT_W:0] sum_im[LANES];

  logic acc_valid;
  logic [LAYER_W-1:0] acc_row;
  logic [SLICE_W-1:0] acc_slice;
  logic signed [RINV_ACC_W-1:0] acc_re[LANES];
  logic signed [RINV_ACC_W-1:0] acc_im[LANES];

  logic biased_valid;
  logic [LAYER_W-1:0] biased_row;
  logic [SLICE_W-1:0] biased_slice;
  logic signed [RINV_ACC_W-1:0] biased_re[LANES];
  logic signed [RINV_ACC_W-1:0] biased_im[LANES];

  logic result_valid;
  logic [LAYER_W-1:0] result_row;
  logic [SLICE_W-1:0] result_slice;
  logic signed [F_W-1:0] result_re[LANES];
  logic signed [F_W-1:0] result_im[LANES];

  logic busy;

  // Step m up, then the slice, then k
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= !skip;
    end else if (active && term == LAST && slice == LAST_SLICE && row == LAST) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      row   <= '0;
      slice <= '0;
      term  <= '0;
    end else if (active) begin
      if (term != LAST) begin
        term <= term + 1'b1;
      end else if (slice != LAST_SLICE) begin
        slice <= slice + 1'b1;
        term  <= row;
      end else begin
        row   <= row + 1'b1;
        slice <= '0;
        term  <= row + 1'b1;
      end
    end
  end

  // Load the inverse, upper triangle only
  for (genvar i = 0; i < NT_MAX; i++) begin : g_row
    for (genvar j = 0; j < NT_MAX; j++) begin : g_column
      if (j >= i) begin : g_upper
        always_ff @(posedge clk) begin
          if (start) begin
            rinv_store_re[i][j] <= rinv_re[i][j];
            rinv_store_im[i][j] <= rinv_im[i][j];
          end
        end
      end else begin : g_lower
        assign rinv_store_re[i][j] = '0;
        assign rinv_store_im[i][j] = '0;
      end
    end
  end

  // Read the operands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
    end else begin
      operand_valid <= active;
    end
  end

  always_ff @(posedge clk) begin
    if (active) begin
      operand_first <= term == row;
      operand_last  <= term == LAST;
      operand_row   <= row;
      operand_slice <= slice;
      operand_a_re  <= rinv_store_re[row][term];
      operand_a_im  <= rinv_store_im[row][term];
      for (int lane = 0; lane < LANES; lane++) begin
        operand_b_re[lane] <= f_re[term][32'(slice)*LANES+lane];
        operand_b_im[lane] <= f_im[term][32'(slice)*LANES+lane];
      end
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= operand_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid) begin
      product_first <= operand_first;
      product_last  <= operand_last;
      product_row   <= operand_row;
      product_slice <= operand_slice;
      for (int lane = 0; lane < LANES; lane++) begin
        product_rr[lane] <= operand_a_re * operand_b_re[lane];
        product_ii[lane] <= operand_a_im * operand_b_im[lane];
        product_ri[lane] <= operand_a_re * operand_b_im[lane];
        product_ir[lane] <= operand_a_im * operand_b_re[lane];
      end
    end
  end

  // Combine the complex parts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      sum_first <= product_first;
      sum_last  <= product_last;
      sum_row   <= product_row;
      sum_slice <= product_slice;
      for (int lane = 0; lane < LANES; lane++) begin
        sum_re[lane] <= (PRODUCT_W + 1)'(product_rr[lane]) - (PRODUCT_W + 1)'(product_ii[lane]);
        sum_im[lane] <= (PRODUCT_W + 1)'(product_ri[lane]) + (PRODUCT_W + 1)'(product_ir[lane]);
      end
    end
  end

  // Accumulate the terms of one row slice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
    end else begin
      acc_valid <= sum_valid && sum_last;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      acc_row   <= sum_row;
      acc_slice <= sum_slice;
      for (int lane = 0; lane < LANES; lane++) begin
        acc_re[lane] <= (sum_first ? '0 : acc_re[lane]) + RINV_ACC_W'(sum_re[lane]);
        acc_im[lane] <= (sum_first ? '0 : acc_im[lane]) + RINV_ACC_W'(sum_im[lane]);
      end
    end
  end

  // Round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      biased_valid <= 1'b0;
    end else begin
      biased_valid <= acc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      biased_row   <= acc_row;
      biased_slice <= acc_slice;
      for (int lane = 0; lane < LANES; lane++) begin
        biased_re[lane] <= acc_re[lane] + HALF;
        biased_im[lane] <= acc_im[lane] + HALF;
      end
    end
  end

  // Shift and saturate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= biased_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (biased_valid) begin
      result_row   <= biased_row;
      result_slice <= biased_slice;
      for (int lane = 0; lane < LANES; lane++) begin
        result_re[lane] <= saturate(biased_re[lane] >>> FILTER_SHIFT);
        result_im[lane] <= saturate(biased_im[lane] >>> FILTER_SHIFT);
      end
    end
  end

  // Filter rows overwrite Q1H rows in place, because row k of F is written only after the
  // last read of row k of Q1H
  for (genvar i = 0; i < NT_MAX; i++) begin : g_filter_row
    for (genvar q = 0; q < NR; q++) begin : g_filter_column
      always_ff @(posedge clk) begin
        if (start) begin
          f_re[i][q] <= F_W'(q_re[i][q]);
          f_im[i][q] <= F_W'(q_im[i][q]);
        end else if (result_valid && result_row == LAYER_W'(i) &&
                     result_slice == SLICE_W'(q / LANES)) begin
          f_re[i][q] <= result_re[q%LANES];
          f_im[i][q] <= result_im[q%LANES];
        end
      end
    end
  end

  // Done once the sequencer has stopped and the pipeline has drained
  assign busy = active || operand_valid || product_valid || sum_valid || acc_valid ||
      biased_valid || result_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (start) begin
      done <= 1'b0;
    end else begin
      done <= !busy;
    end
  end

endmodule
