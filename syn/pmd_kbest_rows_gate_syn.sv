// K-best row store behind the clock gate, layout wrapper

module pmd_kbest_rows_gate_syn
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX     = NT_MAX_HS,
    localparam int unsigned PIVOT_SQ_W = 2 * KB_R_W - 1,
    localparam int unsigned ROW_WORD_W = 2 * NT_MAX * KB_R_W + PIVOT_SQ_W
) (
    input logic clk,
    input logic rst_n,

    // Events from the neighbouring units and the register file
    input logic re_issue,
    input logic llr_valid,
    input logic group_take,
    input logic force_enable,

    // Information broadcast, in and retimed
    input  logic              info_valid,
    input  logic [ CTX_W-1:0] info_ctx,
    input  logic [   K_W-1:0] info_k,
    input  logic [NT_MAX-1:0] info_zero_layer,
    output logic              retimed_valid,
    output logic [ CTX_W-1:0] retimed_ctx,
    output logic [   K_W-1:0] retimed_k,
    output logic [NT_MAX-1:0] retimed_zero_layer,

    // Parameter broadcast, the tree row of layer 0
    input logic                          param_valid,
    input logic                          param_kbest,
    input logic [ CTX_W-1:0]             param_ctx,
    input logic [NT_MAX-1:0][KB_R_W-1:0] row_re,
    input logic [NT_MAX-1:0][KB_R_W-1:0] row_im,

    // Row read, as the level above requests it
    input  logic                  read_enable,
    input  logic [     CTX_W-1:0] read_ctx,
    output logic [ROW_WORD_W-1:0] read_row
);

  logic                         held_rst_n;
  logic                         held_re_issue;
  logic                         held_group_take;
  logic                         held_force_enable;
  logic                         held_read_enable;
  logic        [     CTX_W-1:0] held_read_ctx;
  logic                         gated_llr_valid;
  logic                         gated_read_enable;
  logic        [     CTX_W-1:0] gated_read_ctx;
  logic        [ROW_WORD_W-1:0] read_word;
  logic        [ROW_WORD_W-1:0] gated_read_word;
  logic        [ROW_WORD_W-1:0] write_word;
  logic        [PIVOT_SQ_W-1:0] pivot_sq;
  logic                         param_store;
  logic                         held_param_kbest;
  logic        [     CTX_W-1:0] held_param_ctx;
  logic signed [    KB_R_W-1:0] kb_r_re           [NT_MAX];
  logic signed [    KB_R_W-1:0] kb_r_im           [NT_MAX];
  logic                         enable;
  logic                         hold;
  logic                         gated_clk;

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info (
      .clk  (clk),
      .rst_n(held_rst_n)
  );

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info_retimed (
      .clk  (gated_clk),
      .rst_n(held_rst_n)
  );

  // Register the terms launched on the free-running clock
  always_ff @(posedge clk) begin
    held_rst_n        <= rst_n;
    held_re_issue     <= re_issue;
    held_group_take   <= group_take;
    held_force_enable <= force_enable;
    held_read_enable  <= read_enable;
    held_read_ctx     <= read_ctx;
    info.valid        <= info_valid;
    info.ctx          <= info_ctx;
    info.k            <= info_k;
    info.zero_layer   <= info_zero_layer;
  end

  // Register the broadcast, as the R inversion drives it
  always_ff @(posedge clk) begin
    if (!held_rst_n) begin
      param_store <= 1'b0;
    end else begin
      param_store <= param_valid;
    end
    held_param_kbest <= param_kbest;
    held_param_ctx   <= param_ctx;
    for (int column = 0; column < NT_MAX; column++) begin
      kb_r_re[column] <= row_re[column];
      kb_r_im[column] <= row_im[column];
    end
  end

  // Tie off the fields that the gate does not pass on
  assign info.slot            = '0;
  assign info.job_id          = '0;
  assign info.group_index     = '0;
  assign info.job_last        = 1'b0;
  assign info.malformed       = 1'b0;
  assign info.bus_error       = 1'b0;
  assign info.layers          = '0;
  assign info.modulation      = MOD_QPSK;
  assign info.gain            = '0;
  assign info.clip            = '0;
  assign info.re_count        = '0;
  assign info.exponent        = '0;
  assign info.input_sat_count = '0;
  assign info.sigma_zero      = 1'b0;
  assign info.input_sat       = 1'b0;

  // Repeat the K-best search's inline pivot square and row packing, here for layer 0
  always_comb begin
    pivot_sq = PIVOT_SQ_W'(kb_r_re[0] * kb_r_re[0]);
    for (int entry = 0; entry < NT_MAX; entry++) begin
      write_word[entry*KB_R_W+:KB_R_W] = kb_r_re[entry];
      write_word[(NT_MAX+entry)*KB_R_W+:KB_R_W] = kb_r_im[entry];
    end
    write_word[ROW_WORD_W-1-:PIVOT_SQ_W] = pivot_sq;
  end

  // Launch the gated terms, as the level above and the list LLR unit do
  always_ff @(posedge gated_clk) begin
    if (!held_rst_n) begin
      gated_read_enable <= 1'b0;
    end else begin
      gated_read_enable <= held_read_enable;
    end
    gated_read_ctx     <= held_read_ctx;
    gated_llr_valid    <= llr_valid;
    retimed_valid      <= info_retimed.valid;
    retimed_ctx        <= info_retimed.ctx;
    retimed_k          <= info_retimed.k;
    retimed_zero_layer <= info_retimed.zero_layer;
  end

  pmd_kbest_gate u_kbest_gate (
      .clk         (clk),
      .rst_n       (held_rst_n),
      .re_issue    (held_re_issue),
      .llr_valid   (gated_llr_valid),
      .group_take  (held_group_take),
      .group_param (param_store && held_param_kbest),
      .info        (info),
      .info_retimed(info_retimed),
      .enable      (enable)
  );

  // Hold the clock on in reset, as the core does
  assign hold = held_force_enable || !held_rst_n;

  pmd_clock_gate u_clock_gate (
      .clk         (clk),
      .enable      (enable),
      .force_enable(hold),
      .gated_clk   (gated_clk)
  );

  pmd_ram_1r1w #(
      .DEPTH(CTX),
      .WIDTH(ROW_WORD_W)
  ) u_row_store (
      .clk          (gated_clk),
      .write_enable (param_store),
      .write_address(held_param_ctx),
      .write_data   (write_word),
      .read_enable  (gated_read_enable),
      .read_address (gated_read_ctx),
      .read_data    (read_word)
  );

  // Register the row on the gated clock, as the level does, then on the free-running clock
  always_ff @(posedge gated_clk) begin
    gated_read_word <= read_word;
  end

  always_ff @(posedge clk) begin
    read_row <= gated_read_word;
  end

endmodule
