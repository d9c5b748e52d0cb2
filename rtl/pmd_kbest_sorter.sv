// K-best insertion-merge engine

module pmd_kbest_sorter
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned COORD = 0,
    parameter int unsigned ENGINE = 0,
    parameter int unsigned ENGINE_W = 2,
    localparam int unsigned DEPTH = 2 * NT_MAX,
    localparam int unsigned LEVEL_W = $clog2(PAM_MAX),
    localparam int unsigned CHILD_W = $clog2(PAM_MAX + 1),
    localparam int unsigned DECIDED = DEPTH - 1 - COORD,
    localparam int unsigned PATH_KEPT = DECIDED > 0 ? DECIDED : 1
) (
    input logic clk,
    input logic rst_n,

    // Expanded parent from the engine's lane
    input logic                              in_start,
    input logic                              in_valid,
    input logic [ ENGINE_W-1:0]              in_engine,
    input logic                              in_slow,
    input logic [  CHILD_W-1:0]              in_children,
    input logic                              in_skip,
    input logic [      K_W-1:0]              in_survivors,
    input logic [PATH_KEPT-1:0][LEVEL_W-1:0] in_path,
    input logic [    PED_W-1:0]              in_child_ped  [PAM_MAX],
    input logic [  LEVEL_W-1:0]              in_child_level[PAM_MAX],

    // Survivors, one per cycle in the pop phase
    output logic                          out_active,
    output logic                          out_start,
    output logic                          out_last,
    output logic                          out_valid,
    output logic [PED_W-1:0]              out_ped,
    output logic [DEPTH-1:0][LEVEL_W-1:0] out_path,
    output logic                          pop_first
);

  localparam int unsigned RANK_W = K_W - 1;
  localparam int unsigned ROW_LEN = PAM_MAX - 2;
  localparam int unsigned KEY_W = PED_W + RANK_W + LEVEL_W;

  // Bound the parents of a level, one at the first level and Mr times more at each level below,
  // up to K
  function automatic int unsigned parent_limit(int unsigned above);
    int unsigned limit;
    limit = 1;
    for (int unsigned level = 0; level < above; level++) begin
      limit = (limit * PAM_MAX < K_MAX) ? limit * PAM_MAX : K_MAX;
    end
    return limit;
  endfunction

  localparam int unsigned PARENTS = parent_limit(DECIDED);
  localparam int unsigned PARENT_W = PARENTS > 1 ? $clog2(PARENTS) : 1;

  typedef enum logic [1:0] {
    ENGINE_IDLE = 2'd0,
    ENGINE_LOAD = 2'd1,
    ENGINE_POP  = 2'd2
  } phase_e;

  // One head per parent, holding the parent's next child as well
  typedef struct packed {
    logic               valid;
    logic [PED_W-1:0]   ped;
    logic [RANK_W-1:0]  parent;
    logic [LEVEL_W-1:0] rank;
    logic [LEVEL_W-1:0] level;
    logic [PED_W-1:0]   next_ped;
    logic [LEVEL_W-1:0] next_level;
  } head_t;

  typedef struct packed {
    logic [PED_W-1:0]   ped;
    logic [LEVEL_W-1:0] level;
  } child_t;

  phase_e                              phase;
  logic   [   RANK_W-1:0]              count;
  logic                                slow;
  logic   [  CHILD_W-1:0]              children;
  logic                                skip;
  logic   [      K_W-1:0]              survivors;

  head_t                               heads        [PARENTS];
  child_t                              rows         [PARENTS] [ROW_LEN];
  logic   [PATH_KEPT-1:0][LEVEL_W-1:0] paths        [PARENTS];

  logic                                load_start;
  logic                                loading;
  logic                                popping;
  logic                                ignore_ped;
  logic   [    KEY_W-1:0]              incoming_key;
  logic   [    KEY_W-1:0]              key          [PARENTS];
  logic                                last_slot;
  head_t                               incoming;
  head_t                               current      [PARENTS];
  logic   [  PARENTS-1:0]              ahead;
  head_t                               updated      [PARENTS];
  head_t                               top;
  logic   [ PARENT_W-1:0]              top_row;
  logic   [ PARENT_W-1:0]              load_row;

  assign load_start = in_start && in_engine == ENGINE_W'(ENGINE);
  assign loading = load_start || phase == ENGINE_LOAD;
  assign popping = phase == ENGINE_POP;
  assign last_slot = count == (slow ? RANK_W'(K_MAX - 1) : RANK_W'(K_FAST_MAX - 1));
  assign top = heads[0];
  assign pop_first = popping && count == '0;

  // Pick the entry to insert
  // A load starts only in the idle phase, where the count is zero, so the count numbers the
  // parents from the first one on.
  always_comb begin
    if (popping) begin
      incoming = '{
          valid: 32'(top.rank) + 1 < 32'(children),
          ped: top.next_ped,
          parent: top.parent,
          rank: top.rank + 1'b1,
          level: top.next_level,
          next_ped: rows[top_row][0].ped,
          next_level: rows[top_row][0].level
      };
    end else begin
      incoming = '{
          valid: in_valid,
          ped: in_child_ped[0],
          parent: count,
          rank: '0,
          level: in_child_level[0],
          next_ped: in_child_ped[1],
          next_level: in_child_level[1]
      };
    end
  end

  // Compare every entry with the new one by {PED, parent rank, SE rank}. A level with K or fewer
  // candidates still runs through the engine, with the PED left out of the key, so that it keeps
  // (parent rank, SE rank) order at the same latency.
  assign ignore_ped   = popping ? skip : in_skip;
  assign incoming_key = {ignore_ped ? '0 : incoming.ped, incoming.parent, incoming.rank};

  always_comb begin
    for (int i = 0; i < PARENTS; i++) begin
      current[i] = heads[i];
      if (load_start) begin
        current[i].valid = 1'b0;
      end
      key[i]   = {ignore_ped ? '0 : current[i].ped, current[i].parent, current[i].rank};
      ahead[i] = current[i].valid && (!incoming.valid || key[i] < incoming_key);
    end
  end

  // Insert, or pop the head and insert in the same step
  always_comb begin
    for (int i = 0; i < PARENTS; i++) begin
      if (popping) begin
        if (i + 1 < PARENTS && ahead[i+1]) begin
          updated[i] = current[i+1];
        end else if (i == 0 || ahead[i]) begin
          updated[i] = incoming;
        end else begin
          updated[i] = current[i];
        end
      end else begin
        if (ahead[i]) begin
          updated[i] = current[i];
        end else if (i == 0 || ahead[i-1]) begin
          updated[i] = incoming;
        end else begin
          updated[i] = current[i-1];
        end
      end
    end
  end

  // Engine phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= ENGINE_IDLE;
      count <= '0;
    end else if (load_start) begin
      phase <= ENGINE_LOAD;
      count <= RANK_W'(1);
    end else if (phase != ENGINE_IDLE) begin
      count <= count + 1'b1;
      if (last_slot) begin
        phase <= (phase == ENGINE_LOAD) ? ENGINE_POP : ENGINE_IDLE;
        count <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      slow      <= in_slow;
      children  <= in_children;
      skip      <= in_skip;
      survivors <= in_survivors;
    end
  end

  // Heads, child rows and parent paths
  // Only valid parents are stored, because they alone fit in the level's bound on parents. The
  // valid parents of an RE arrive first, so their ranks address the rows directly.
  assign top_row  = PARENTS > 1 ? PARENT_W'(top.parent) : '0;
  assign load_row = PARENTS > 1 ? PARENT_W'(incoming.parent) : '0;

  always_ff @(posedge clk) begin
    if (loading || popping) begin
      heads <= updated;
    end
    if (loading && incoming.valid) begin
      for (int j = 0; j < ROW_LEN; j++) begin
        rows[load_row][j] <= '{ped: in_child_ped[j+2], level: in_child_level[j+2]};
      end
      paths[load_row] <= in_path;
    end else if (popping && top.valid) begin
      for (int j = 0; j + 1 < ROW_LEN; j++) begin
        rows[top_row][j] <= rows[top_row][j+1];
      end
    end
  end

  // Register the popped survivor with its path. The levels below are still zero, so they are
  // not registered.
  logic [DEPTH-COORD-1:0][LEVEL_W-1:0] survivor_path;

  always_ff @(posedge clk) begin
    out_ped <= top.ped;
    survivor_path[0] <= top.level;
    for (int d = 1; d < DEPTH - COORD; d++) begin
      survivor_path[d] <= paths[top_row][d-1];
    end
    if (!rst_n) begin
      out_active <= 1'b0;
      out_start  <= 1'b0;
      out_last   <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      out_active <= popping;
      out_start  <= pop_first;
      out_last   <= popping && last_slot;
      out_valid  <= popping && top.valid && K_W'(count) < survivors;
    end
  end

  assign out_path = (DEPTH * LEVEL_W)'(survivor_path) << (COORD * LEVEL_W);

endmodule
