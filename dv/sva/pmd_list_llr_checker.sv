// List LLR unit checker

module pmd_list_llr_checker
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX  = 4,
    parameter int unsigned LANES   = 2,
    parameter int unsigned DEPTH   = 2 * NT_MAX,
    parameter int unsigned LEVEL_W = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   slot_start     [ LANES],
    input logic                                   slot_last      [ LANES],
    input logic                                   slot_valid     [ LANES],
    input logic        [  PED_W-1:0]              slot_ped       [ LANES],
    input logic        [  DEPTH-1:0][LEVEL_W-1:0] slot_path      [ LANES],
    input logic        [        3:0]              lane_layers    [ LANES],
    input logic        [        2:0]              lane_bits      [ LANES],
    input logic        [PAM_MAX-1:0][        3:0] lane_axis_label[ LANES],
    input logic        [  Q_MAX-1:0][        3:0] lane_bit_map   [ LANES],
    input logic                                   hdr_valid,
    input logic        [  CTX_W-1:0]              hdr_ctx,
    input logic                                   next_hdr_valid,
    input logic        [  CTX_W-1:0]              next_ctx,
    input logic                                   out_valid,
    input logic signed [   LI_W-1:0]              out_llr        [NT_MAX][Q_MAX],
    input logic                                   out_missing    [NT_MAX][Q_MAX]
);

  localparam int unsigned PENDING = 8;

  // Best candidate per lane and the RE lists waiting for their LLRs
  logic                                  best_seen     [  LANES];
  logic [          PED_W-1:0]            best_ped      [  LANES];
  logic [         NT_MAX-1:0][Q_MAX-1:0] best_bits     [  LANES];
  logic [         NT_MAX-1:0][Q_MAX-1:0] slot_bits     [  LANES];
  logic [         NT_MAX-1:0][Q_MAX-1:0] slot_used     [  LANES];
  logic [         NT_MAX-1:0][Q_MAX-1:0] pending_bits  [PENDING];
  logic [         NT_MAX-1:0][Q_MAX-1:0] pending_used  [PENDING];
  logic [$clog2(PENDING)-1:0]            write_index;
  logic [$clog2(PENDING)-1:0]            read_index;
  logic [  $clog2(PENDING):0]            pending_count;
  logic                                  any_last;
  logic [          LANES-1:0]            lasts;
  logic [         NT_MAX-1:0][Q_MAX-1:0] sign_wrong;
  logic [         NT_MAX-1:0][Q_MAX-1:0] missing_wrong;

  default clocking @(posedge clk);
  endclocking

  // A look-back that can reach a reset edge takes rst_n as well. The values sampled there
  // are those from before the reset, and the disable does not cover the cycle after it.
  default disable iff (!rst_n);

  // Label each candidate's bits from its path
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int layer = 0; layer < NT_MAX; layer++) begin
        for (int b = 0; b < Q_MAX; b++) begin
          logic [2:0] entry;
          logic [3:0] label;
          entry = lane_bit_map[lane][b][2:0];
          label = lane_axis_label[lane][slot_path[lane][2*layer+32'(entry[2])]];
          slot_bits[lane][layer][b] = label[entry[1:0]];
          slot_used[lane][layer][b] = 32'(layer) < 32'(lane_layers[lane]) &&
              32'(b) < 32'(lane_bits[lane]);
        end
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lasts[lane] = slot_last[lane];
    end
    any_last = lasts != '0;
  end

  // Track the smallest PED of each list, the first one on a tie
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n) begin
        best_seen[lane] <= 1'b0;
      end else if (slot_valid[lane] &&
                   (slot_start[lane] || !best_seen[lane] || slot_ped[lane] < best_ped[lane])) begin
        best_seen[lane] <= 1'b1;
        best_ped[lane]  <= slot_ped[lane];
        best_bits[lane] <= slot_bits[lane];
      end else if (slot_start[lane]) begin
        best_seen[lane] <= 1'b0;
      end
    end
  end

  // Queue each finished list's best bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index   <= '0;
      read_index    <= '0;
      pending_count <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (slot_last[lane]) begin
          if (slot_valid[lane] &&
              (slot_start[lane] || !best_seen[lane] || slot_ped[lane] < best_ped[lane])) begin
            pending_bits[write_index] <= slot_bits[lane];
          end else begin
            pending_bits[write_index] <= best_bits[lane];
          end
          pending_used[write_index] <= slot_used[lane];
        end
      end
      write_index <= write_index + $clog2(PENDING)'(any_last);
      read_index <= read_index + $clog2(PENDING)'(out_valid);
      pending_count <= pending_count + ($clog2(
          PENDING
      ) + 1)'(any_last) - ($clog2(
          PENDING
      ) + 1)'(out_valid);
    end
  end

  // Compare every LLR's sign with the best candidate's bit
  always_comb begin
    for (int layer = 0; layer < NT_MAX; layer++) begin
      for (int b = 0; b < Q_MAX; b++) begin
        logic bit_one;
        bit_one = pending_bits[read_index][layer][b];
        sign_wrong[layer][b] = pending_used[read_index][layer][b] &&
            ((out_llr[layer][b] > 0 && bit_one) || (out_llr[layer][b] < 0 && !bit_one));
        missing_wrong[layer][b] = out_missing[layer][b] &&
            out_llr[layer][b] != 1 && out_llr[layer][b] != -1;
      end
    end
  end

  one_list_at_a_time :
  assert property ($countones(lasts) <= 1)
  else $error("two lists finished in one cycle");

  llr_follows_a_list :
  assert property (out_valid |-> pending_count != '0)
  else $error("LLRs with no finished list");

  sign_agrees_with_best :
  assert property (out_valid |-> sign_wrong == '0)
  else $error("LLR sign disagrees with the best candidate, bits %h", sign_wrong);

  missing_is_unit :
  assert property (out_valid |-> missing_wrong == '0)
  else $error("missing hypothesis with a value other than +1 or -1");

  // The look-ahead for the label store names the next header's context
  next_header_follows :
  assert property (next_hdr_valid |=> hdr_valid && hdr_ctx == $past(next_ctx))
  else $error("look-ahead context %0d, header context %0d", $past(next_ctx), hdr_ctx);

  header_announced :
  assert property (hdr_valid |-> $past(rst_n && next_hdr_valid))
  else $error("header without look-ahead");

  // Cover a missing hypothesis
  missing_seen :
  cover property (out_valid && out_missing[0][0]);

endmodule
