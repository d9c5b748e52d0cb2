// R inversion layout wrapper

// Lays out the R inversion's own logic, from its input stage (the group capture, the sigma
// square and the reciprocal request select) through the shared reciprocal to the parameter
// registers. Synthesize it with the shells syn/pmd_rinv_backsub_shell_syn.sv,
// syn/pmd_rinv_filter_shell_syn.sv and syn/pmd_rinv_scale_shell_syn.sv in place of the three
// sub-units, which are laid out on their own. The selected group and the bit-label table are
// shifted in from a narrow chain, and the parameters are folded onto a few pins. The chain,
// the label table and the fold are not part of the design.

module pmd_rinv_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_CPE,
    parameter int unsigned NT_MAX = NT_MAX_CPE,
    parameter int unsigned LOAD_W = 8,
    parameter int unsigned OBSERVE_W = 8,
    localparam int unsigned LAYER_W = $clog2(NT_MAX)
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

  // Selected group, as the selector's output register drives it, and the label table
  typedef struct packed {
    logic [CTX_W-1:0]                             ctx;
    logic [JOB_ID_W-1:0]                          job_id;
    logic [GROUP_IDX_W-1:0]                       group_index;
    logic [3:0]                                   layers;
    mod_e                                         modulation;
    det_mode_e                                    det_mode;
    logic                                         bank;
    logic                                         sigma_zero;
    logic [SIGMA_E_W-1:0]                         sigma_e;
    logic [NT_MAX-1:0][NT_MAX-1:0][QR_W-1:0]      r_re;
    logic [NT_MAX-1:0][NT_MAX-1:0][QR_W-1:0]      r_im;
    logic [NT_MAX-1:0][NR-1:0][QR_W-1:0]          q_re;
    logic [NT_MAX-1:0][NR-1:0][QR_W-1:0]          q_im;
    logic [NT_MAX-1:0][LAYER_W-1:0]               perm;
    logic                                         rank_deficient;
    logic                                         kbest;
    logic [BANKS-1:0][MODS-1:0][PAM_MAX-1:0][3:0] axis_labels;
    logic [BANKS-1:0][MODS-1:0][Q_MAX-1:0][3:0]   bit_maps;
  } loaded_t;

  // Parameters that the R inversion's own registers drive. The filter and the scales come
  // from the sub-unit shells, so they are left out.
  typedef struct packed {
    logic [PARAM_UNITS-1:0]                    store;
    logic [CTX_W-1:0]                          ctx;
    logic                                      kbest;
    logic                                      rank_deficient;
    logic                                      recip_sat;
    logic [MVE_SHIFT_W-1:0]                    mve_shift;
    logic [NT_MAX-1:0][LAYER_W-1:0]            perm;
    logic [NT_MAX-1:0][NT_MAX-1:0][KB_R_W-1:0] kb_r_re;
    logic [NT_MAX-1:0][NT_MAX-1:0][KB_R_W-1:0] kb_r_im;
    logic [PED_SHIFT_W-1:0]                    ped_shift;
    logic [PAM_MAX-1:0][3:0]                   axis_label;
    logic [Q_MAX-1:0][3:0]                     bit_map;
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

  // Shift the group and the label table in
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
  assign selected.job_id         = loaded.job_id;
  assign selected.group_index    = loaded.group_index;
  assign selected.layers         = loaded.layers;
  assign selected.modulation     = loaded.modulation;
  assign selected.det_mode       = loaded.det_mode;
  assign selected.bank           = loaded.bank;
  assign selected.sigma_zero     = loaded.sigma_zero;
  assign selected.sigma_e        = loaded.sigma_e;
  assign selected.rank_deficient = loaded.rank_deficient;
  assign selected.kbest          = loaded.kbest;

  always_comb begin
    for (int row = 0; row < NT_MAX; row++) begin
      for (int column = 0; column < NT_MAX; column++) begin
        selected.r_re[row][column] = loaded.r_re[row][column];
        selected.r_im[row][column] = loaded.r_im[row][column];
      end
      for (int antenna = 0; antenna < NR; antenna++) begin
        selected.q_re[row][antenna] = loaded.q_re[row][antenna];
        selected.q_im[row][antenna] = loaded.q_im[row][antenna];
      end
      selected.perm[row] = loaded.perm[row];
    end
  end

  // Read the bit labels in the same cycle, as the register file does
  always_comb begin
    tables.axis_label = '0;
    tables.bit_map    = '0;
    if (32'(tables.label_mod) < MODS) begin
      tables.axis_label = loaded.axis_labels[tables.label_bank][tables.label_mod];
      tables.bit_map    = loaded.bit_maps[tables.label_bank][tables.label_mod];
    end
  end

  // Tie the threshold half of the table port, which the R inversion leaves unused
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
    observed.axis_label     = param.axis_label;
    observed.bit_map        = param.bit_map;
    for (int row = 0; row < NT_MAX; row++) begin
      for (int column = 0; column < NT_MAX; column++) begin
        observed.kb_r_re[row][column] = param.kb_r_re[row][column];
        observed.kb_r_im[row][column] = param.kb_r_im[row][column];
      end
      observed.perm[row] = param.perm[row];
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
