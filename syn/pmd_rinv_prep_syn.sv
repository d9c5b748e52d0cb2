// R inversion prep stage layout wrapper

// A reduced pmd_rinv_syn for layout. It drives the real half of R above the diagonal, the
// permutation and the group fields that the R inversion reads, and ties Q1H, the imaginary
// half of R and the bit-label table low, so that synthesis removes their capture registers
// and every copy of them in the later stages. Only the diagonal of the K-best tree matrix is
// folded, so the other tree entries go too. The prep stage keeps the capture of the real half
// with its enable and masks, the diagonal tree entries, the sigma square, the diagonal minimum
// and the reciprocal request select into the shared reciprocal. Synthesize it flat, or
// across module boundaries, with the same shells as pmd_rinv_syn. The chain and the fold are
// not part of the design.

module pmd_rinv_prep_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_CPE,
    parameter int unsigned NT_MAX = NT_MAX_CPE,
    parameter int unsigned LOAD_W = 8,
    parameter int unsigned OBSERVE_W = 8,
    localparam int unsigned LAYER_W = $clog2(NT_MAX),
    localparam int unsigned TRIANGLE = NT_MAX * (NT_MAX + 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // Load chain
    input logic [LOAD_W-1:0] load_data,

    // Group handshake from the selector
    input  logic in_valid,
    output logic in_ready,

    // Parameter broadcast
    output logic param_valid,

    // Folded outputs
    output logic [OBSERVE_W-1:0] observe
);

  // Selected group fields that the R inversion reads, with R above the diagonal row by row
  typedef struct packed {
    logic [CTX_W-1:0]               ctx;
    logic [3:0]                     layers;
    mod_e                           modulation;
    logic [SIGMA_E_W-1:0]           sigma_e;
    logic [TRIANGLE-1:0][QR_W-1:0]  r_re;
    logic [NT_MAX-1:0][LAYER_W-1:0] perm;
    logic                           rank_deficient;
    logic                           kbest;
  } loaded_t;

  // Parameters from the R inversion's own registers that depend on the driven fields
  typedef struct packed {
    logic [PARAM_UNITS-1:0]         store;
    logic [CTX_W-1:0]               ctx;
    logic                           kbest;
    logic                           rank_deficient;
    logic                           recip_sat;
    logic [MVE_SHIFT_W-1:0]         mve_shift;
    logic [NT_MAX-1:0][LAYER_W-1:0] perm;
    logic [NT_MAX-1:0][KB_R_W-1:0]  kb_r_diag;
    logic [PED_SHIFT_W-1:0]         ped_shift;
  } observed_t;

  logic      [$bits(loaded_t)-1:0] chain;
  loaded_t                         loaded;
  logic                            held_in_valid;
  observed_t                       observed;

  pmd_qrd_out_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) selected (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_grp_param_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) param (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_table_if tables (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Shift the group in
  pmd_load_chain_syn #(
      .WIDTH ($bits(loaded_t)),
      .LOAD_W(LOAD_W)
  ) u_load (
      .clk      (clk),
      .load_data(load_data),
      .chain    (chain)
  );

  assign loaded = loaded_t'(chain);

  // Register the handshakes, as the selector and the parameter sinks drive and take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_in_valid <= 1'b0;
      param_valid   <= 1'b0;
    end else begin
      held_in_valid <= in_valid;
      param_valid   <= param.valid;
    end
    in_ready <= selected.ready;
  end

  // Drive the selected group
  assign selected.valid          = held_in_valid;
  assign selected.ctx            = loaded.ctx;
  assign selected.job_id         = '0;
  assign selected.group_index    = '0;
  assign selected.layers         = loaded.layers;
  assign selected.modulation     = loaded.modulation;
  assign selected.det_mode       = DET_AUTO;
  assign selected.bank           = 1'b0;
  assign selected.sigma_zero     = 1'b0;
  assign selected.sigma_e        = loaded.sigma_e;
  assign selected.rank_deficient = loaded.rank_deficient;
  assign selected.kbest          = loaded.kbest;

  // Unpack R above the diagonal, and tie the rest of R and Q1H low
  always_comb begin
    int entry;
    entry = 0;
    for (int row = 0; row < NT_MAX; row++) begin
      for (int column = 0; column < NT_MAX; column++) begin
        selected.r_re[row][column] = '0;
        selected.r_im[row][column] = '0;
        if (column >= row) begin
          selected.r_re[row][column] = loaded.r_re[entry];
          entry++;
        end
      end
      for (int antenna = 0; antenna < NR; antenna++) begin
        selected.q_re[row][antenna] = '0;
        selected.q_im[row][antenna] = '0;
      end
      selected.perm[row] = loaded.perm[row];
    end
  end

  // Tie the table port, whose labels are read only for the broadcast
  assign tables.axis_label       = '0;
  assign tables.bit_map          = '0;
  assign tables.threshold_bank   = 1'b0;
  assign tables.threshold_mod    = MOD_QPSK;
  assign tables.threshold_bucket = '0;
  assign tables.threshold        = '0;

  pmd_rinv #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_rinv (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (selected.sink),
      .param (param.source),
      .labels(tables.label_user)
  );

  // Fold the parameters onto the pins. They leave the R inversion's parameter registers, so
  // no flop is added in front of the fold.
  always_comb begin
    observed.store          = param.store;
    observed.ctx            = param.ctx;
    observed.kbest          = param.kbest;
    observed.rank_deficient = param.rank_deficient;
    observed.recip_sat      = param.recip_sat;
    observed.mve_shift      = param.mve_shift;
    observed.ped_shift      = param.ped_shift;
    for (int row = 0; row < NT_MAX; row++) begin
      observed.kb_r_diag[row] = param.kb_r_re[row][row];
      observed.perm[row]      = param.perm[row];
    end
  end

  pmd_observe_syn #(
      .WIDTH    ($bits(observed_t)),
      .OBSERVE_W(OBSERVE_W),
      .CAPTURE  (1'b0)
  ) u_observe (
      .clk    (clk),
      .bits   (observed),
      .observe(observe)
  );

endmodule
