// K-best sorter engine layout wrapper

module pmd_kbest_sorter_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned COORD = 0,
    parameter int unsigned ENGINE = 0,
    parameter int unsigned ENGINE_W = $clog2(2 * K_FAST_MAX / RE_INTERVAL_HS),
    localparam int unsigned DEPTH = 2 * NT_MAX,
    localparam int unsigned LEVEL_W = $clog2(PAM_MAX),
    localparam int unsigned CHILD_W = $clog2(PAM_MAX + 1),
    localparam int unsigned DECIDED = DEPTH - 1 - COORD,
    localparam int unsigned PATH_KEPT = DECIDED > 0 ? DECIDED : 1
) (
    input logic clk,
    input logic rst_n,

    // Expanded parent from the lane's expander
    input logic                                    in_start,
    input logic                                    in_valid,
    input logic [       ENGINE_W-1:0]              in_engine,
    input logic                                    in_slow,
    input logic [        CHILD_W-1:0]              in_children,
    input logic                                    in_skip,
    input logic [            K_W-1:0]              in_survivors,
    input logic [      PATH_KEPT-1:0][LEVEL_W-1:0] in_path,
    input logic [  PAM_MAX*PED_W-1:0]              in_child_ped,
    input logic [PAM_MAX*LEVEL_W-1:0]              in_child_level,

    // Survivors to the level's output select
    output logic                          out_active,
    output logic                          out_start,
    output logic                          out_last,
    output logic                          out_valid,
    output logic [PED_W-1:0]              out_ped,
    output logic [DEPTH-1:0][LEVEL_W-1:0] out_path,
    output logic                          pop_first
);

  logic                              held_start;
  logic                              held_valid;
  logic [ ENGINE_W-1:0]              held_engine;
  logic                              held_slow;
  logic [  CHILD_W-1:0]              held_children;
  logic                              held_skip;
  logic [      K_W-1:0]              held_survivors;
  logic [PATH_KEPT-1:0][LEVEL_W-1:0] held_path;
  logic [    PED_W-1:0]              held_child_ped   [PAM_MAX];
  logic [  LEVEL_W-1:0]              held_child_level [PAM_MAX];

  logic                              sorter_active;
  logic                              sorter_start;
  logic                              sorter_last;
  logic                              sorter_valid;
  logic [    PED_W-1:0]              sorter_ped;
  logic [    DEPTH-1:0][LEVEL_W-1:0] sorter_path;
  logic                              sorter_pop_first;

  // Register the inputs, as the expander drives them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_start <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      held_start <= in_start;
      held_valid <= in_valid;
    end
    held_engine    <= in_engine;
    held_slow      <= in_slow;
    held_children  <= in_children;
    held_skip      <= in_skip;
    held_survivors <= in_survivors;
    held_path      <= in_path;
    for (int child = 0; child < PAM_MAX; child++) begin
      held_child_ped[child]   <= in_child_ped[child*PED_W+:PED_W];
      held_child_level[child] <= in_child_level[child*LEVEL_W+:LEVEL_W];
    end
  end

  pmd_kbest_sorter #(
      .NT_MAX  (NT_MAX),
      .COORD   (COORD),
      .ENGINE  (ENGINE),
      .ENGINE_W(ENGINE_W)
  ) u_sorter (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_start      (held_start),
      .in_valid      (held_valid),
      .in_engine     (held_engine),
      .in_slow       (held_slow),
      .in_children   (held_children),
      .in_skip       (held_skip),
      .in_survivors  (held_survivors),
      .in_path       (held_path),
      .in_child_ped  (held_child_ped),
      .in_child_level(held_child_level),
      .out_active    (sorter_active),
      .out_start     (sorter_start),
      .out_last      (sorter_last),
      .out_valid     (sorter_valid),
      .out_ped       (sorter_ped),
      .out_path      (sorter_path),
      .pop_first     (sorter_pop_first)
  );

  // Register the outputs, as the level's output select and header queue take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_active <= 1'b0;
      out_start  <= 1'b0;
      out_last   <= 1'b0;
      out_valid  <= 1'b0;
      pop_first  <= 1'b0;
    end else begin
      out_active <= sorter_active;
      out_start  <= sorter_start;
      out_last   <= sorter_last;
      out_valid  <= sorter_valid;
      pop_first  <= sorter_pop_first;
    end
    out_ped  <= sorter_ped;
    out_path <= sorter_path;
  end

endmodule
