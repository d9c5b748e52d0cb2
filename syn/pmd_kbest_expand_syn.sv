// K-best expander layout wrapper

module pmd_kbest_expand_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned COORD = 0,
    parameter int unsigned ENGINE_W = $clog2(2 * K_FAST_MAX / RE_INTERVAL_HS),
    localparam int unsigned DEPTH = 2 * NT_MAX,
    localparam int unsigned LEVEL_W = $clog2(PAM_MAX),
    localparam int unsigned CHILD_W = $clog2(PAM_MAX + 1),
    localparam int unsigned ROW_W = KB_R_W + 1,
    localparam int unsigned PIVOT_SQ_W = 2 * KB_R_W - 1,
    localparam int unsigned DECIDED = DEPTH - 1 - COORD,
    localparam int unsigned PATH_KEPT = DECIDED > 0 ? DECIDED : 1
) (
    input logic clk,
    input logic rst_n,

    // Parent from the level above
    input logic                              in_start,
    input logic                              in_valid,
    input logic [    PED_W-1:0]              in_ped,
    input logic [PATH_KEPT-1:0][LEVEL_W-1:0] in_path,

    // RE settings and tree row of the level
    input logic        [       ENGINE_W-1:0] re_engine,
    input logic                              re_slow,
    input logic                              re_hold,
    input logic                              re_bypass,
    input logic        [        CHILD_W-1:0] re_children,
    input logic                              re_skip,
    input logic        [            K_W-1:0] re_survivors,
    input mod_e                              re_modulation,
    input logic        [    PED_SHIFT_W-1:0] re_ped_shift,
    input logic signed [         KB_Z_W-1:0] re_z,
    input logic        [PATH_KEPT*ROW_W-1:0] re_row,
    input logic signed [         KB_R_W-1:0] re_pivot,
    input logic        [     PIVOT_SQ_W-1:0] re_pivot_sq,

    // Children to the sorter engines
    output logic                                    out_start,
    output logic                                    out_valid,
    output logic [       ENGINE_W-1:0]              out_engine,
    output logic                                    out_slow,
    output logic [        CHILD_W-1:0]              out_children,
    output logic                                    out_skip,
    output logic [            K_W-1:0]              out_survivors,
    output logic [      PATH_KEPT-1:0][LEVEL_W-1:0] out_path,
    output logic [  PAM_MAX*PED_W-1:0]              out_child_ped,
    output logic [PAM_MAX*LEVEL_W-1:0]              out_child_level
);

  logic                                       held_start;
  logic                                       held_valid;
  logic        [      PED_W-1:0]              held_ped;
  logic        [  PATH_KEPT-1:0][LEVEL_W-1:0] held_path;
  logic        [   ENGINE_W-1:0]              held_engine;
  logic                                       held_slow;
  logic                                       held_hold;
  logic                                       held_bypass;
  logic        [    CHILD_W-1:0]              held_children;
  logic                                       held_skip;
  logic        [        K_W-1:0]              held_survivors;
  mod_e                                       held_modulation;
  logic        [PED_SHIFT_W-1:0]              held_ped_shift;
  logic signed [     KB_Z_W-1:0]              held_z;
  logic signed [      ROW_W-1:0]              held_row          [PATH_KEPT];
  logic signed [     KB_R_W-1:0]              held_pivot;
  logic        [ PIVOT_SQ_W-1:0]              held_pivot_sq;

  logic                                       expand_start;
  logic                                       expand_valid;
  logic        [   ENGINE_W-1:0]              expand_engine;
  logic                                       expand_slow;
  logic        [    CHILD_W-1:0]              expand_children;
  logic                                       expand_skip;
  logic        [        K_W-1:0]              expand_survivors;
  logic        [  PATH_KEPT-1:0][LEVEL_W-1:0] expand_path;
  logic        [      PED_W-1:0]              expand_child_ped  [  PAM_MAX];
  logic        [    LEVEL_W-1:0]              expand_child_level[  PAM_MAX];

  // Register the inputs, as the level above and the level's settings drive them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_start <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      held_start <= in_start;
      held_valid <= in_valid;
    end
    held_ped        <= in_ped;
    held_path       <= in_path;
    held_engine     <= re_engine;
    held_slow       <= re_slow;
    held_hold       <= re_hold;
    held_bypass     <= re_bypass;
    held_children   <= re_children;
    held_skip       <= re_skip;
    held_survivors  <= re_survivors;
    held_modulation <= re_modulation;
    held_ped_shift  <= re_ped_shift;
    held_z          <= re_z;
    held_pivot      <= re_pivot;
    held_pivot_sq   <= re_pivot_sq;
    for (int d = 0; d < PATH_KEPT; d++) begin
      held_row[d] <= re_row[d*ROW_W+:ROW_W];
    end
  end

  pmd_kbest_expand #(
      .NT_MAX  (NT_MAX),
      .COORD   (COORD),
      .ENGINE_W(ENGINE_W)
  ) u_expand (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_start       (held_start),
      .in_valid       (held_valid),
      .in_ped         (held_ped),
      .in_path        (held_path),
      .re_engine      (held_engine),
      .re_slow        (held_slow),
      .re_hold        (held_hold),
      .re_bypass      (held_bypass),
      .re_children    (held_children),
      .re_skip        (held_skip),
      .re_survivors   (held_survivors),
      .re_modulation  (held_modulation),
      .re_ped_shift   (held_ped_shift),
      .re_z           (held_z),
      .re_row         (held_row),
      .re_pivot       (held_pivot),
      .re_pivot_sq    (held_pivot_sq),
      .out_start      (expand_start),
      .out_valid      (expand_valid),
      .out_engine     (expand_engine),
      .out_slow       (expand_slow),
      .out_children   (expand_children),
      .out_skip       (expand_skip),
      .out_survivors  (expand_survivors),
      .out_path       (expand_path),
      .out_child_ped  (expand_child_ped),
      .out_child_level(expand_child_level)
  );

  // Register the outputs, as the sorter engines take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_start <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      out_start <= expand_start;
      out_valid <= expand_valid;
    end
    out_engine    <= expand_engine;
    out_slow      <= expand_slow;
    out_children  <= expand_children;
    out_skip      <= expand_skip;
    out_survivors <= expand_survivors;
    out_path      <= expand_path;
    for (int child = 0; child < PAM_MAX; child++) begin
      out_child_ped[child*PED_W+:PED_W]       <= expand_child_ped[child];
      out_child_level[child*LEVEL_W+:LEVEL_W] <= expand_child_level[child];
    end
  end

endmodule
