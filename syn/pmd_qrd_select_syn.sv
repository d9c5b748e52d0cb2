// QRD output and selector layout wrapper

// Lays out the path from the QRD's row stores through its pivot order select into the
// selector's metric stage, with no flop between. Synthesize it with the shells
// syn/pmd_qrd_norm_shell_syn.sv and syn/pmd_qrd_step_shell_syn.sv in place of the norm unit
// and the column steps, so that the QRD keeps its own logic and its row stores. The group
// information is shifted in from a narrow chain, and the selector's outputs are folded onto a
// few pins. The chain, the threshold table and the fold are not part of the design.
//
// REDUCED folds only the diagonal of R, the permutation and the selector's decision, so that
// synthesis removes Q1H, the rest of R, the group fields and the fault event behind the fold,
// with the row-store macros that hold only Q1H and the imaginary half of R. The path from the
// row stores through the diagonal's pivot order select into the metric stage stays whole.
// Hierarchical synthesis removes this logic only when it optimizes across module boundaries.
// Flat synthesis merges the identical input latches of the eight row stores into one set.

module pmd_qrd_select_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_CPE,
    parameter int unsigned NT_MAX = NT_MAX_CPE,
    parameter int unsigned LOAD_W = 8,
    parameter int unsigned OBSERVE_W = 8,
    parameter bit REDUCED = 1'b0,
    localparam int unsigned LAYER_W = $clog2(NT_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Load chain
    input logic [LOAD_W-1:0] load_data,

    // Handshakes
    input  logic in_valid,
    output logic in_ready,
    output logic out_valid,
    input  logic out_ready,

    // Folded outputs
    output logic [OBSERVE_W-1:0] observe
);

  // Group information, as the normalizer drives it, and the threshold table
  typedef struct packed {
    logic [CTX_W-1:0]                                      ctx;
    logic [JOB_ID_W-1:0]                                   job_id;
    logic [GROUP_IDX_W-1:0]                                group_index;
    logic [3:0]                                            layers;
    mod_e                                                  modulation;
    det_mode_e                                             det_mode;
    logic                                                  bank;
    logic                                                  sigma_zero;
    logic [SIGMA_E_W-1:0]                                  sigma_e;
    logic [BANKS-1:0][MODS-1:0][BUCKETS-1:0][METRIC_W-1:0] thresholds;
  } loaded_t;

  // Selected group, and the QRD's fault event
  typedef struct packed {
    logic [CTX_W-1:0]                        ctx;
    logic [JOB_ID_W-1:0]                     job_id;
    logic [GROUP_IDX_W-1:0]                  group_index;
    logic [3:0]                              layers;
    mod_e                                    modulation;
    det_mode_e                               det_mode;
    logic                                    bank;
    logic                                    sigma_zero;
    logic [SIGMA_E_W-1:0]                    sigma_e;
    logic [NT_MAX-1:0][NT_MAX-1:0][QR_W-1:0] r_re;
    logic [NT_MAX-1:0][NT_MAX-1:0][QR_W-1:0] r_im;
    logic [NT_MAX-1:0][NR-1:0][QR_W-1:0]     q_re;
    logic [NT_MAX-1:0][NR-1:0][QR_W-1:0]     q_im;
    logic [NT_MAX-1:0][LAYER_W-1:0]          perm;
    logic                                    rank_deficient;
    logic                                    kbest;
    logic                                    fault_valid;
    fault_code_e                             fault_code;
    logic [JOB_ID_W-1:0]                     fault_job_id;
    logic [GROUP_IDX_W-1:0]                  fault_group_index;
  } observed_t;

  logic      [$bits(loaded_t)-1:0] chain;
  loaded_t                         loaded;
  logic                            held_in_valid;
  logic                            held_out_ready;
  observed_t                       observed;

  pmd_qrd_in_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) channel (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_qrd_out_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) qrd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_qrd_out_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) selected (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if fault (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_table_if tables (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Shift the group information and the thresholds in
  pmd_load_chain_syn #(
      .WIDTH ($bits(loaded_t)),
      .LOAD_W(LOAD_W)
  ) u_load (
      .clk      (clk),
      .load_data(load_data),
      .chain    (chain)
  );

  assign loaded = loaded_t'(chain);

  // Register the handshakes, as the normalizer and the R inversion drive and take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_in_valid <= 1'b0;
      out_valid     <= 1'b0;
    end else begin
      held_in_valid <= in_valid;
      out_valid     <= selected.valid;
    end
    held_out_ready <= out_ready;
    in_ready       <= channel.ready;
  end

  // Drive the group information. The channel reaches only the norm unit shell.
  assign channel.valid       = held_in_valid;
  assign channel.ctx         = loaded.ctx;
  assign channel.job_id      = loaded.job_id;
  assign channel.group_index = loaded.group_index;
  assign channel.layers      = loaded.layers;
  assign channel.modulation  = loaded.modulation;
  assign channel.det_mode    = loaded.det_mode;
  assign channel.bank        = loaded.bank;
  assign channel.sigma_zero  = loaded.sigma_zero;
  assign channel.sigma_e     = loaded.sigma_e;

  always_comb begin
    for (int antenna = 0; antenna < NR; antenna++) begin
      for (int layer = 0; layer < NT_MAX; layer++) begin
        channel.h_re[antenna][layer] = '0;
        channel.h_im[antenna][layer] = '0;
      end
    end
  end

  pmd_qrd #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_qrd (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (channel.sink),
      .out  (qrd.source),
      .fault(fault.source)
  );

  // Read the threshold table in the same cycle, as the register file does
  always_comb begin
    tables.threshold = '0;
    if (32'(tables.threshold_mod) < MODS) begin
      tables.threshold =
          loaded.thresholds[tables.threshold_bank][tables.threshold_mod][tables.threshold_bucket];
    end
  end

  // Tie the label half of the table port, which the selector leaves unused
  assign tables.label_bank = 1'b0;
  assign tables.label_mod  = MOD_QPSK;
  assign tables.axis_label = '0;
  assign tables.bit_map    = '0;

  pmd_select #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_select (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (qrd.sink),
      .out   (selected.source),
      .tables(tables.threshold_user)
  );

  assign selected.ready = held_out_ready;

  // Fold the selected group onto the pins. It leaves the selector's output register and the
  // fault event leaves flops of the QRD, so no flop is added in front of the fold.
  always_comb begin
    observed       = '0;
    observed.kbest = selected.kbest;
    for (int row = 0; row < NT_MAX; row++) begin
      observed.r_re[row][row] = selected.r_re[row][row];
      observed.perm[row]      = selected.perm[row];
    end

    if (!REDUCED) begin
      observed.ctx               = selected.ctx;
      observed.job_id            = selected.job_id;
      observed.group_index       = selected.group_index;
      observed.layers            = selected.layers;
      observed.modulation        = selected.modulation;
      observed.det_mode          = selected.det_mode;
      observed.bank              = selected.bank;
      observed.sigma_zero        = selected.sigma_zero;
      observed.sigma_e           = selected.sigma_e;
      observed.rank_deficient    = selected.rank_deficient;
      observed.fault_valid       = fault.valid;
      observed.fault_code        = fault.code;
      observed.fault_job_id      = fault.job_id;
      observed.fault_group_index = fault.group_index;
      for (int row = 0; row < NT_MAX; row++) begin
        for (int column = 0; column < NT_MAX; column++) begin
          observed.r_re[row][column] = selected.r_re[row][column];
          observed.r_im[row][column] = selected.r_im[row][column];
        end
        for (int antenna = 0; antenna < NR; antenna++) begin
          observed.q_re[row][antenna] = selected.q_re[row][antenna];
          observed.q_im[row][antenna] = selected.q_im[row][antenna];
        end
      end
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
