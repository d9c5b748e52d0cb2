// R inverse back substitution

module pmd_rinv_backsub
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          skip,
    input  logic signed [       QR_W-1:0] r_re       [NT_MAX][NT_MAX],
    input  logic signed [       QR_W-1:0] r_im       [NT_MAX][NT_MAX],
    input  logic        [  RECIP_Z_W-1:0] z          [NT_MAX],
    input  logic        [RECIP_POS_W-1:0] position   [NT_MAX],
    input  logic        [     RINV_W-2:0] diag       [NT_MAX],
    input  logic        [ RINV_ACC_W-1:0] diag_energy[NT_MAX],
    output logic                          done,
    output logic signed [     RINV_W-1:0] rinv_re    [NT_MAX][NT_MAX],
    output logic signed [     RINV_W-1:0] rinv_im    [NT_MAX][NT_MAX],
    output logic        [ RINV_ACC_W-1:0] row_energy [NT_MAX]
);

  localparam int unsigned LAYER_W = $clog2(NT_MAX);
  localparam int unsigned PRODUCT_W = QR_W + RINV_W;
  localparam int unsigned SCALED_W = RINV_W + RECIP_Z_W + 1;
  localparam int unsigned SQUARE_W = 2 * RINV_W;
  localparam logic [LAYER_W-1:0] LAST = LAYER_W'(NT_MAX - 1);
  localparam logic signed [SCALED_W-1:0] SCALED_HALF = SCALED_W'(1) << (RECIP_Z_FRAC - 1);

  // Saturate to the signed width of an R inverse word
  function automatic logic signed [RINV_W-1:0] saturate(logic signed [RINV_ACC_W-1:0] value);
    if (value > RINV_ACC_W'((1 << (RINV_W - 1)) - 1)) begin
      return RINV_W'((1 << (RINV_W - 1)) - 1);
    end else if (value < -RINV_ACC_W'(1 << (RINV_W - 1))) begin
      return RINV_W'(-(1 << (RINV_W - 1)));
    end
    return RINV_W'(value);
  endfunction

  logic signed [QR_W-1:0] r_store_re[NT_MAX][NT_MAX];
  logic signed [QR_W-1:0] r_store_im[NT_MAX][NT_MAX];
  logic [RECIP_Z_W-1:0] z_store[NT_MAX];
  logic [RECIP_POS_W-1:0] position_store[NT_MAX];
  logic [NT_MAX-1:0] written[NT_MAX];

  // Sequencer over rows i, columns j and terms k
  logic active;
  logic [LAYER_W-1:0] row;
  logic [LAYER_W-1:0] column;
  logic [LAYER_W-1:0] term;
  logic operand_ready;
  logic issue;

  // Multiply-accumulate pipeline
  logic operand_valid;
  logic operand_first;
  logic operand_last;
  logic [LAYER_W-1:0] operand_row;
  logic [LAYER_W-1:0] operand_column;
  logic signed [QR_W-1:0] operand_a_re;
  logic signed [QR_W-1:0] operand_a_im;
  logic signed [RINV_W-1:0] operand_b_re;
  logic signed [RINV_W-1:0] operand_b_im;

  logic product_valid;
  logic product_first;
  logic product_last;
  logic [LAYER_W-1:0] product_row;
  logic [LAYER_W-1:0] product_column;
  logic signed [PRODUCT_W-1:0] product_rr;
  logic signed [PRODUCT_W-1:0] product_ii;
  logic signed [PRODUCT_W-1:0] product_ri;
  logic signed [PRODUCT_W-1:0] product_ir;

  logic sum_valid;
  logic sum_first;
  logic sum_last;
  logic [LAYER_W-1:0] sum_row;
  logic [LAYER_W-1:0] sum_column;
  logic signed [PRODUCT_W:0] sum_re;
  logic signed [PRODUCT_W:0] sum_im;

  logic acc_valid;
  logic [LAYER_W-1:0] acc_row;
  logic [LAYER_W-1:0] acc_column;
  logic signed [RINV_ACC_W-1:0] acc_re;
  logic signed [RINV_ACC_W-1:0] acc_im;

  // Rounding and scaling pipeline
  logic biased_valid;
  logic [LAYER_W-1:0] biased_row;
  logic [LAYER_W-1:0] biased_column;
  logic signed [RINV_ACC_W-1:0] biased_re;
  logic signed [RINV_ACC_W-1:0] biased_im;
  logic signed [RINV_ACC_W-1:0] half;

  logic reduced_valid;
  logic [LAYER_W-1:0] reduced_row;
  logic [LAYER_W-1:0] reduced_column;
  logic signed [RINV_W-1:0] reduced_re;
  logic signed [RINV_W-1:0] reduced_im;

  logic scaled_valid;
  logic [LAYER_W-1:0] scaled_row;
  logic [LAYER_W-1:0] scaled_column;
  logic signed [SCALED_W-1:0] scaled_re;
  logic signed [SCALED_W-1:0] scaled_im;

  logic result_valid;
  logic [LAYER_W-1:0] result_row;
  logic [LAYER_W-1:0] result_column;
  logic signed [RINV_W-1:0] result_re;
  logic signed [RINV_W-1:0] result_im;

  // Row energy pipeline
  logic square_valid;
  logic [LAYER_W-1:0] square_row;
  logic [SQUARE_W-1:0] square_re;
  logic [SQUARE_W-1:0] square_im;

  logic energy_valid;
  logic [LAYER_W-1:0] energy_row;
  logic [SQUARE_W:0] energy;

  logic busy;

  // Operand of the next term, ready once its column entry is written
  assign operand_ready = term == column || written[term][column];
  assign issue = active && operand_ready;

  // Step k down, then j up, then i down
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= !skip;
    end else if (issue && term == row + 1'b1 && column == LAST && row == '0) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row    <= '0;
      column <= '0;
      term   <= '0;
    end else if (start) begin
      row    <= LAST - 1'b1;
      column <= LAST;
      term   <= LAST;
    end else if (issue) begin
      if (term != row + 1'b1) begin
        term <= term - 1'b1;
      end else if (column != LAST) begin
        column <= column + 1'b1;
        term   <= column + 1'b1;
      end else begin
        row    <= row - 1'b1;
        column <= row;
        term   <= row;
      end
    end
  end

  // Load the group
  always_ff @(posedge clk) begin
    if (start) begin
      r_store_re     <= r_re;
      r_store_im     <= r_im;
      z_store        <= z;
      position_store <= position;
    end
  end

  // Read the operands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
    end else begin
      operand_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      operand_first  <= term == column;
      operand_last   <= term == row + 1'b1;
      operand_row    <= row;
      operand_column <= column;
      operand_a_re   <= r_store_re[row][term];
      operand_a_im   <= r_store_im[row][term];
      operand_b_re   <= rinv_re[term][column];
      operand_b_im   <= rinv_im[term][column];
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
      product_first  <= operand_first;
      product_last   <= operand_last;
      product_row    <= operand_row;
      product_column <= operand_column;
      product_rr     <= operand_a_re * operand_b_re;
      product_ii     <= operand_a_im * operand_b_im;
      product_ri     <= operand_a_re * operand_b_im;
      product_ir     <= operand_a_im * operand_b_re;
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
      sum_first  <= product_first;
      sum_last   <= product_last;
      sum_row    <= product_row;
      sum_column <= product_column;
      sum_re     <= (PRODUCT_W + 1)'(product_rr) - (PRODUCT_W + 1)'(product_ii);
      sum_im     <= (PRODUCT_W + 1)'(product_ri) + (PRODUCT_W + 1)'(product_ir);
    end
  end

  // Accumulate the terms of one entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
    end else begin
      acc_valid <= sum_valid && sum_last;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      acc_row    <= sum_row;
      acc_column <= sum_column;
      acc_re     <= (sum_first ? '0 : acc_re) + RINV_ACC_W'(sum_re);
      acc_im     <= (sum_first ? '0 : acc_im) + RINV_ACC_W'(sum_im);
    end
  end

  // Add half of the row's reciprocal exponent
  assign half = position_store[acc_row] == '0 ? '0 :
      RINV_ACC_W'(1) << (position_store[acc_row] - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      biased_valid <= 1'b0;
    end else begin
      biased_valid <= acc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      biased_row    <= acc_row;
      biased_column <= acc_column;
      biased_re     <= acc_re + half;
      biased_im     <= acc_im + half;
    end
  end

  // Shift by the exponent and saturate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reduced_valid <= 1'b0;
    end else begin
      reduced_valid <= biased_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (biased_valid) begin
      reduced_row    <= biased_row;
      reduced_column <= biased_column;
      reduced_re     <= saturate(biased_re >>> position_store[biased_row]);
      reduced_im     <= saturate(biased_im >>> position_store[biased_row]);
    end
  end

  // Multiply by the row's reciprocal mantissa
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scaled_valid <= 1'b0;
    end else begin
      scaled_valid <= reduced_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reduced_valid) begin
      scaled_row    <= reduced_row;
      scaled_column <= reduced_column;
      scaled_re     <= reduced_re * $signed({1'b0, z_store[reduced_row]});
      scaled_im     <= reduced_im * $signed({1'b0, z_store[reduced_row]});
    end
  end

  // Negate, round and saturate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= scaled_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scaled_valid) begin
      result_row <= scaled_row;
      result_column <= scaled_column;
      result_re <= saturate((RINV_ACC_W'(SCALED_HALF) - RINV_ACC_W'(scaled_re)) >>> RECIP_Z_FRAC);
      result_im <= saturate((RINV_ACC_W'(SCALED_HALF) - RINV_ACC_W'(scaled_im)) >>> RECIP_Z_FRAC);
    end
  end

  // Inverse storage, diagonal at load and upper triangle from the pipeline
  for (genvar i = 0; i < NT_MAX; i++) begin : g_row
    for (genvar j = 0; j < NT_MAX; j++) begin : g_column
      if (j > i) begin : g_upper
        always_ff @(posedge clk) begin
          if (result_valid && result_row == LAYER_W'(i) && result_column == LAYER_W'(j)) begin
            rinv_re[i][j] <= result_re;
            rinv_im[i][j] <= result_im;
          end
        end

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            written[i][j] <= 1'b0;
          end else if (start) begin
            written[i][j] <= 1'b0;
          end else if (result_valid && result_row == LAYER_W'(i) &&
                       result_column == LAYER_W'(j)) begin
            written[i][j] <= 1'b1;
          end
        end
      end else if (j == i) begin : g_diag
        always_ff @(posedge clk) begin
          if (start) begin
            rinv_re[i][j] <= $signed({1'b0, diag[i]});
          end
        end

        assign rinv_im[i][j] = '0;
        assign written[i][j] = 1'b1;
      end else begin : g_lower
        assign rinv_re[i][j] = '0;
        assign rinv_im[i][j] = '0;
        assign written[i][j] = 1'b0;
      end
    end
  end

  // Square each new entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
    end else begin
      square_valid <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      square_row <= result_row;
      square_re  <= SQUARE_W'(result_re * result_re);
      square_im  <= SQUARE_W'(result_im * result_im);
    end
  end

  // Sum the parts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_valid <= 1'b0;
    end else begin
      energy_valid <= square_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid) begin
      energy_row <= square_row;
      energy     <= (SQUARE_W + 1)'(square_re) + (SQUARE_W + 1)'(square_im);
    end
  end

  // Accumulate the energy of each row
  for (genvar i = 0; i < NT_MAX; i++) begin : g_energy
    always_ff @(posedge clk) begin
      if (start) begin
        row_energy[i] <= diag_energy[i];
      end else if (energy_valid && energy_row == LAYER_W'(i)) begin
        row_energy[i] <= row_energy[i] + RINV_ACC_W'(energy);
      end
    end
  end

  // Done once the sequencer has stopped and the pipeline has drained
  assign busy = active || operand_valid || product_valid || sum_valid || acc_valid ||
      biased_valid || reduced_valid || scaled_valid || result_valid || square_valid ||
      energy_valid;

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
