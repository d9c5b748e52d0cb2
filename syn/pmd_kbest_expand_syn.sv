// K-best expander layout wrapper

// The inputs are shifted in from a narrow chain and the outputs are folded onto a few pins
// (pmd_load_chain_syn and pmd_observe_syn), so the pin count stays the same at the CPE's
// size. The chain and the fold are not part of the design.

module pmd_kbest_expand_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned RE_INTERVAL = RE_INTERVAL_HS,
    parameter int unsigned COORD = 0,
    parameter int unsigned LOAD_W = 8,
    parameter int unsigned OBSERVE_W = 8,
    localparam int unsigned ENGINE_W = $clog2(2 * K_FAST_MAX / RE_INTERVAL),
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

    // Parent handshake from the level above
    input logic in_start,
    input logic in_valid,

    // Load chain
    input logic [LOAD_W-1:0] load_data,

    // Child handshake to the sorter engines
    output logic out_start,
    output logic out_valid,

    // Folded outputs
    output logic [OBSERVE_W-1:0] observe
);

  // Parent and RE settings, as the level above and the level's settings drive them
  typedef struct packed {
    logic [PED_W-1:0]                  ped;
    logic [PATH_KEPT-1:0][LEVEL_W-1:0] path;
    logic [ENGINE_W-1:0]               engine;
    logic                              slow;
    logic                              hold;
    logic                              bypass;
    logic [CHILD_W-1:0]                children;
    logic                              skip;
    logic [K_W-1:0]                    survivors;
    mod_e                              modulation;
    logic [PED_SHIFT_W-1:0]            ped_shift;
    logic [KB_Z_W-1:0]                 z;
    logic [PATH_KEPT-1:0][ROW_W-1:0]   row;
    logic [KB_R_W-1:0]                 pivot;
    logic [PIVOT_SQ_W-1:0]             pivot_sq;
  } loaded_t;

  // Children, as the sorter engines take them
  typedef struct packed {
    logic [ENGINE_W-1:0]               engine;
    logic                              slow;
    logic [CHILD_W-1:0]                children;
    logic                              skip;
    logic [K_W-1:0]                    survivors;
    logic [PATH_KEPT-1:0][LEVEL_W-1:0] path;
    logic [PAM_MAX-1:0][PED_W-1:0]     child_ped;
    logic [PAM_MAX-1:0][LEVEL_W-1:0]   child_level;
  } observed_t;

  logic        [$bits(loaded_t)-1:0]              chain;
  loaded_t                                        loaded;
  logic                                           held_start;
  logic                                           held_valid;
  logic signed [          ROW_W-1:0]              held_row          [PATH_KEPT];
  observed_t                                      observed;

  logic                                           expand_start;
  logic                                           expand_valid;
  logic        [       ENGINE_W-1:0]              expand_engine;
  logic                                           expand_slow;
  logic        [        CHILD_W-1:0]              expand_children;
  logic                                           expand_skip;
  logic        [            K_W-1:0]              expand_survivors;
  logic        [      PATH_KEPT-1:0][LEVEL_W-1:0] expand_path;
  logic        [          PED_W-1:0]              expand_child_ped  [  PAM_MAX];
  logic        [        LEVEL_W-1:0]              expand_child_level[  PAM_MAX];

  // Shift the parent and the RE settings in
  pmd_load_chain_syn #(
      .WIDTH ($bits(loaded_t)),
      .LOAD_W(LOAD_W)
  ) u_load (
      .clk      (clk),
      .load_data(load_data),
      .chain    (chain)
  );

  assign loaded = loaded_t'(chain);

  always_comb begin
    for (int d = 0; d < PATH_KEPT; d++) begin
      held_row[d] = loaded.row[d];
    end
  end

  // Register the parent handshake, as the level above drives it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_start <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      held_start <= in_start;
      held_valid <= in_valid;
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
      .in_ped         (loaded.ped),
      .in_path        (loaded.path),
      .re_engine      (loaded.engine),
      .re_slow        (loaded.slow),
      .re_hold        (loaded.hold),
      .re_bypass      (loaded.bypass),
      .re_children    (loaded.children),
      .re_skip        (loaded.skip),
      .re_survivors   (loaded.survivors),
      .re_modulation  (loaded.modulation),
      .re_ped_shift   (loaded.ped_shift),
      .re_z           (loaded.z),
      .re_row         (held_row),
      .re_pivot       (loaded.pivot),
      .re_pivot_sq    (loaded.pivot_sq),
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

  // Register the child handshake, as the sorter engines take it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_start <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      out_start <= expand_start;
      out_valid <= expand_valid;
    end
  end

  // Take the children into flops and fold them onto the pins
  always_comb begin
    observed.engine    = expand_engine;
    observed.slow      = expand_slow;
    observed.children  = expand_children;
    observed.skip      = expand_skip;
    observed.survivors = expand_survivors;
    observed.path      = expand_path;
    for (int child = 0; child < PAM_MAX; child++) begin
      observed.child_ped[child]   = expand_child_ped[child];
      observed.child_level[child] = expand_child_level[child];
    end
  end

  pmd_observe_syn #(
      .WIDTH    ($bits(observed_t)),
      .OBSERVE_W(OBSERVE_W)
  ) u_observe (
      .clk    (clk),
      .bits   (observed),
      .observe(observe)
  );

endmodule
