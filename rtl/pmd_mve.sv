// Matrix-vector engine

module pmd_mve
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned Y_W = 21
) (
    input logic                 clk,
    input logic                 rst_n,
          pmd_re_if.sink        re,
          pmd_grp_param_if.sink param,
          pmd_vec_if.source     out
);

  localparam int unsigned ROW_W = $clog2(NT_MAX);
  localparam int unsigned WORD_W = 2 * NR * F_W;
  localparam int unsigned LEVELS = $clog2(NR);
  localparam int unsigned PRODUCT_W = F_W + Y_W;
  localparam int unsigned READ = 0;
  localparam int unsigned COMBINE = READ + 3;
  localparam int unsigned BIAS = COMBINE + LEVELS + 1;
  localparam int unsigned STAGES = BIAS + 1;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(NT_MAX - 1);
  localparam logic signed [MVE_ACC_W-1:0] X_MAX = MVE_ACC_W'((1 << (X_W - 1)) - 1);
  localparam logic signed [MVE_ACC_W-1:0] X_MIN = -MVE_ACC_W'(1 << (X_W - 1));
  localparam logic signed [MVE_ACC_W-1:0] Z_MAX = MVE_ACC_W'((1 << (KB_Z_W - 1)) - 1);
  localparam logic signed [MVE_ACC_W-1:0] Z_MIN = -MVE_ACC_W'(1 << (KB_Z_W - 1));

  typedef struct packed {
    logic [ROW_W-1:0]       row;
    logic                   last;
    logic                   kbest;
    logic [MVE_SHIFT_W-1:0] shift;
    re_tag_t                tag;
  } row_op_t;

  // Saturate to the detector's word
  function automatic logic signed [KB_Z_W-1:0] saturate(logic signed [MVE_ACC_W-1:0] value,
                                                        logic kbest);
    logic signed [MVE_ACC_W-1:0] high;
    logic signed [MVE_ACC_W-1:0] low;
    high = kbest ? Z_MAX : X_MAX;
    low  = kbest ? Z_MIN : X_MIN;
    if (value > high) begin
      return KB_Z_W'(high);
    end else if (value < low) begin
      return KB_Z_W'(low);
    end
    return KB_Z_W'(value);
  endfunction

  // Local copy of F per context, staged on arrival and written one row per cycle
  logic signed [F_W-1:0] stage_re[NT_MAX][NR];
  logic signed [F_W-1:0] stage_im[NT_MAX][NR];
  logic [CTX_W-1:0] stage_ctx;
  logic writing;
  logic [ROW_W-1:0] write_row;
  logic [WORD_W-1:0] write_word;
  logic [MVE_SHIFT_W-1:0] shift_store[CTX];
  logic [CTX-1:0] kbest_store;

  // Current RE
  logic signed [Y_W-1:0] y_re[NR];
  logic signed [Y_W-1:0] y_im[NR];
  re_tag_t tag;
  logic tag_kbest;
  logic [MVE_SHIFT_W-1:0] tag_shift;
  logic issuing;
  logic [ROW_W-1:0] issue_row;

  // Row pipeline
  logic [STAGES-1:0] op_valid;
  row_op_t op[STAGES];
  logic [WORD_W-1:0] read_word;
  logic signed [Y_W-1:0] read_y_re[NR];
  logic signed [Y_W-1:0] read_y_im[NR];
  logic signed [Y_W-1:0] held_y_re[NR];
  logic signed [Y_W-1:0] held_y_im[NR];
  logic signed [F_W-1:0] row_re[NR];
  logic signed [F_W-1:0] row_im[NR];
  logic signed [PRODUCT_W-1:0] product_rr[NR];
  logic signed [PRODUCT_W-1:0] product_ii[NR];
  logic signed [PRODUCT_W-1:0] product_ri[NR];
  logic signed [PRODUCT_W-1:0] product_ir[NR];
  logic signed [MVE_ACC_W-1:0] tree_re[LEVELS+1][NR];
  logic signed [MVE_ACC_W-1:0] tree_im[LEVELS+1][NR];
  logic signed [MVE_ACC_W-1:0] biased_re;
  logic signed [MVE_ACC_W-1:0] biased_im;
  logic signed [MVE_ACC_W-1:0] half;

  // Stage a new broadcast. An RE comes at least one cycle after its broadcast, so row k is
  // written one cycle before the RE reads it and needs no bypass.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing <= 1'b0;
    end else if (param.store[PARAM_MVE]) begin
      writing <= 1'b1;
    end else if (writing && write_row == LAST_ROW) begin
      writing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (param.store[PARAM_MVE]) begin
      stage_re <= param.f_re;
      stage_im <= param.f_im;
      stage_ctx <= param.ctx;
      shift_store[param.ctx] <= param.mve_shift;
      kbest_store[param.ctx] <= param.kbest;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || param.store[PARAM_MVE]) begin
      write_row <= '0;
    end else if (writing) begin
      write_row <= write_row + 1'b1;
    end
  end

  always_comb begin
    for (int antenna = 0; antenna < NR; antenna++) begin
      write_word[(2*antenna)*F_W+:F_W]   = stage_re[write_row][antenna];
      write_word[(2*antenna+1)*F_W+:F_W] = stage_im[write_row][antenna];
    end
  end

  pmd_ram_1r1w #(
      .DEPTH(CTX * NT_MAX),
      .WIDTH(WORD_W)
  ) u_filter_store (
      .clk          (clk),
      .write_enable (writing),
      .write_address({stage_ctx, write_row}),
      .write_data   (write_word),
      .read_enable  (issuing),
      .read_address ({tag.ctx, issue_row}),
      .read_data    (read_word)
  );

  // Take an RE and issue its rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
    end else if (re.valid) begin
      issuing <= 1'b1;
    end else if (issue_row == LAST_ROW) begin
      issuing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (re.valid) begin
      y_re      <= re.y_re;
      y_im      <= re.y_im;
      tag       <= re.tag;
      tag_kbest <= kbest_store[re.tag.ctx];
      tag_shift <= shift_store[re.tag.ctx];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || re.valid) begin
      issue_row <= '0;
    end else if (issuing) begin
      issue_row <= issue_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= '0;
    end else begin
      op_valid <= {op_valid[STAGES-2:0], issuing};
    end
  end

  always_ff @(posedge clk) begin
    if (issuing) begin
      op[READ] <= '{
          row: issue_row,
          last: issue_row == LAST_ROW,
          kbest: tag_kbest,
          shift: tag_shift,
          tag: tag
      };
      read_y_re <= y_re;
      read_y_im <= y_im;
    end
  end

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_op
    always_ff @(posedge clk) begin
      op[stage] <= op[stage-1];
    end
  end

  // Register the row, keeping the store's read time out of the multiply stage
  always_ff @(posedge clk) begin
    for (int antenna = 0; antenna < NR; antenna++) begin
      row_re[antenna] <= read_word[(2*antenna)*F_W+:F_W];
      row_im[antenna] <= read_word[(2*antenna+1)*F_W+:F_W];
    end
    held_y_re <= read_y_re;
    held_y_im <= read_y_im;
  end

  // Multiply
  always_ff @(posedge clk) begin
    for (int antenna = 0; antenna < NR; antenna++) begin
      product_rr[antenna] <= row_re[antenna] * held_y_re[antenna];
      product_ii[antenna] <= row_im[antenna] * held_y_im[antenna];
      product_ri[antenna] <= row_re[antenna] * held_y_im[antenna];
      product_ir[antenna] <= row_im[antenna] * held_y_re[antenna];
    end
  end

  // Combine the complex parts
  always_ff @(posedge clk) begin
    for (int antenna = 0; antenna < NR; antenna++) begin
      tree_re[0][antenna] <= MVE_ACC_W'(product_rr[antenna]) - MVE_ACC_W'(product_ii[antenna]);
      tree_im[0][antenna] <= MVE_ACC_W'(product_ri[antenna]) + MVE_ACC_W'(product_ir[antenna]);
    end
  end

  // Add pairs, one tree level per stage
  for (genvar level = 1; level <= LEVELS; level++) begin : g_tree
    for (genvar index = 0; index < (NR >> level); index++) begin : g_pair
      always_ff @(posedge clk) begin
        tree_re[level][index] <= tree_re[level-1][2*index] + tree_re[level-1][2*index+1];
        tree_im[level][index] <= tree_im[level-1][2*index] + tree_im[level-1][2*index+1];
      end
    end
    for (genvar index = NR >> level; index < NR; index++) begin : g_unused
      assign tree_re[level][index] = '0;
      assign tree_im[level][index] = '0;
    end
  end

  // Add half of the group's shift
  assign half = op[BIAS-1].shift == '0 ? '0 : MVE_ACC_W'(1) << (op[BIAS-1].shift - 1'b1);

  always_ff @(posedge clk) begin
    biased_re <= tree_re[LEVELS][0] + half;
    biased_im <= tree_im[LEVELS][0] + half;
  end

  // Shift, saturate and collect the rows
  always_ff @(posedge clk) begin
    if (op_valid[BIAS]) begin
      out.x_re[op[BIAS].row] <= saturate(biased_re >>> op[BIAS].shift, op[BIAS].kbest);
      out.x_im[op[BIAS].row] <= saturate(biased_im >>> op[BIAS].shift, op[BIAS].kbest);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= op_valid[BIAS] && op[BIAS].last;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid[BIAS] && op[BIAS].last) begin
      out.tag <= op[BIAS].tag;
    end
  end

endmodule
