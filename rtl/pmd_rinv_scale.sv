// LMMSE bias and LLR scale per layer

module pmd_rinv_scale
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX  = 4,
    parameter  int unsigned NOISE_W = 19,
    localparam int unsigned LAYER_W = $clog2(NT_MAX)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic                            kbest,
    input  logic        [              3:0] layers,
    input  logic        [   RINV_ACC_W-1:0] row_energy       [NT_MAX],
    input  logic        [      NOISE_W-1:0] noise_power,
    input  logic                            sigma_positive,
    input  logic        [              5:0] energy,
    input  logic        [    RECIP_Z_W-1:0] kbest_scale,
    input  logic signed [SCALE_SHIFT_W-1:0] kbest_scale_shift,
    output logic                            request_valid,
    output logic        [   RECIP_IN_W-1:0] request_value,
    output logic        [      LAYER_W-1:0] request_index,
    input  logic                            request_grant,
    input  logic                            result_valid,
    input  logic        [      LAYER_W-1:0] result_index,
    input  logic        [    RECIP_Z_W-1:0] result_z,
    input  logic        [  RECIP_POS_W-1:0] result_position,
    input  logic                            result_saturated,
    output logic                            done,
    output logic                            saturated,
    output logic        [       BETA_W-1:0] beta             [NT_MAX],
    output logic        [    RECIP_Z_W-1:0] scale            [NT_MAX],
    output logic signed [SCALE_SHIFT_W-1:0] scale_shift      [NT_MAX]
);

  localparam int unsigned ENERGY_SHIFT = 24;
  localparam int unsigned T_W = RINV_ACC_W - ENERGY_SHIFT;
  localparam int unsigned PRODUCT_W = NOISE_W + T_W;
  localparam int unsigned MSE_W = PRODUCT_W - BETA_FRAC;
  localparam int unsigned BIAS_W = 2 * BETA_W;
  localparam logic signed [SCALE_SHIFT_W-1:0] SCALE_OFFSET = 10;
  localparam logic [RINV_ACC_W-1:0] ENERGY_HALF = RINV_ACC_W'(1) << (ENERGY_SHIFT - 1);
  localparam logic [PRODUCT_W-1:0] PRODUCT_HALF = PRODUCT_W'(1) << (BETA_FRAC - 1);
  localparam logic [BETA_W-1:0] ONE = BETA_W'(1) << BETA_FRAC;
  localparam logic [LAYER_W:0] COUNT_MAX = (LAYER_W + 1)'(NT_MAX);

  logic [RINV_ACC_W-1:0] energy_store[NT_MAX];
  logic [NOISE_W-1:0] noise_store;
  logic sigma_positive_store;
  logic [5:0] symbol_energy;
  logic [LAYER_W:0] layer_count;
  logic [LAYER_W:0] feed;
  logic feed_valid;

  logic t_valid;
  logic [LAYER_W-1:0] t_index;
  logic [T_W-1:0] t;

  logic product_valid;
  logic [LAYER_W-1:0] product_index;
  logic [PRODUCT_W-1:0] product;

  logic biased_valid;
  logic [LAYER_W-1:0] biased_index;
  logic [PRODUCT_W-1:0] biased;

  logic mse_valid;
  logic [LAYER_W-1:0] mse_index;
  logic [MSE_W-1:0] mse_raw;
  logic [BETA_W-1:0] mse;
  logic [BETA_W-1:0] beta_next;
  logic [BETA_W-1:0] mse_limited;

  logic bias_valid;
  logic [LAYER_W-1:0] bias_index;
  logic [BIAS_W-1:0] bias_product;

  logic value_valid;
  logic [RECIP_IN_W-1:0] value[NT_MAX];
  logic [LAYER_W:0] values_ready;
  logic [LAYER_W:0] requested;
  logic [LAYER_W:0] returned;
  logic running;

  // Hold the group's inputs, because the earlier stage takes its next group at once
  always_ff @(posedge clk) begin
    if (start) begin
      energy_store <= row_energy;
      noise_store <= noise_power;
      sigma_positive_store <= sigma_positive;
      symbol_energy <= energy;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_count <= '0;
    end else if (start) begin
      layer_count <= (32'(layers) > NT_MAX) ? COUNT_MAX : (LAYER_W + 1)'(layers);
    end
  end

  assign feed_valid = running && feed < layer_count;

  // Feed one layer per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (start) begin
      running <= !kbest;
    end else if (running && returned == layer_count) begin
      running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      feed <= '0;
    end else if (feed_valid) begin
      feed <= feed + 1'b1;
    end
  end

  // Round the row energy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_valid <= 1'b0;
    end else begin
      t_valid <= feed_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_valid) begin
      t_index <= LAYER_W'(feed);
      t       <= T_W'((energy_store[LAYER_W'(feed)] + ENERGY_HALF) >> ENERGY_SHIFT);
    end
  end

  // Multiply by the noise power
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= t_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (t_valid) begin
      product_index <= t_index;
      product       <= noise_store * t;
    end
  end

  // Add half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      biased_valid <= 1'b0;
    end else begin
      biased_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      biased_index <= product_index;
      biased       <= product + PRODUCT_HALF;
    end
  end

  // Clamp the MSE inside (0, 1) and take the bias
  // A clamp at either end keeps the scale reciprocal of a layer with a very
  // high or very low SINR from saturating. Without sigma the MSE stays zero.
  assign mse_raw = MSE_W'(biased >> BETA_FRAC);

  always_comb begin
    if (!sigma_positive_store) begin
      mse_limited = '0;
    end else if (mse_raw >= MSE_W'(ONE)) begin
      mse_limited = ONE - 1'b1;
    end else if (mse_raw == '0) begin
      mse_limited = BETA_W'(1);
    end else begin
      mse_limited = BETA_W'(mse_raw);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mse_valid <= 1'b0;
    end else begin
      mse_valid <= biased_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (biased_valid) begin
      mse_index <= biased_index;
      mse       <= mse_limited;
      beta_next <= ONE - mse_limited;
    end
  end

  // Multiply bias by MSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bias_valid <= 1'b0;
    end else begin
      bias_valid <= mse_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mse_valid) begin
      bias_index   <= mse_index;
      bias_product <= beta_next * mse;
    end
  end

  // Multiply by the symbol energy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_valid <= 1'b0;
    end else begin
      value_valid <= bias_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bias_valid) begin
      value[bias_index] <= RECIP_IN_W'(symbol_energy * bias_product);
    end
  end

  // Request the reciprocals in layer order
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      values_ready <= '0;
      requested    <= '0;
    end else begin
      if (value_valid) begin
        values_ready <= values_ready + 1'b1;
      end
      if (request_valid && request_grant) begin
        requested <= requested + 1'b1;
      end
    end
  end

  assign request_valid = running && requested < values_ready;
  assign request_index = LAYER_W'(requested);
  assign request_value = value[LAYER_W'(requested)];

  // Collect the scales
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      returned  <= '0;
      saturated <= 1'b0;
    end else if (result_valid) begin
      returned  <= returned + 1'b1;
      saturated <= saturated | result_saturated;
    end
  end

  for (genvar layer = 0; layer < NT_MAX; layer++) begin : g_layer
    always_ff @(posedge clk) begin
      if (start) begin
        beta[layer] <= '0;
        if (kbest && 32'(layer) < 32'(layers)) begin
          scale[layer]       <= kbest_scale;
          scale_shift[layer] <= kbest_scale_shift;
        end else begin
          scale[layer]       <= '0;
          scale_shift[layer] <= '0;
        end
      end else begin
        if (mse_valid && mse_index == LAYER_W'(layer)) begin
          beta[layer] <= beta_next;
        end
        if (result_valid && result_index == LAYER_W'(layer)) begin
          scale[layer]       <= result_z;
          scale_shift[layer] <= $signed(SCALE_SHIFT_W'(result_position)) - SCALE_OFFSET;
        end
      end
    end
  end

  // Done when every layer's scale has returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (start) begin
      done <= 1'b0;
    end else begin
      done <= !running;
    end
  end

endmodule
