// Normalizer layout wrapper

// The packet reader's record and channel beats are shifted in from a narrow chain, and the
// outputs are folded onto a few pins (pmd_load_chain_syn and pmd_observe_syn). The
// handshakes and enables have pins of their own. The chain and the fold are not part of the
// design.

module pmd_normalize_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_CPE,
    parameter int unsigned NT_MAX = NT_MAX_CPE,
    parameter int unsigned Y_W = Y_W_CPE,
    parameter bit DMA = 1'b1,
    parameter int unsigned LOAD_W = 8,
    parameter int unsigned OBSERVE_W = 8,
    localparam int unsigned CH_BEATS = NR * NT_MAX / 2,
    localparam int unsigned CH_BEAT_W = $clog2(CH_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // Load chain
    input logic [LOAD_W-1:0] load_data,

    // Handshakes and enables
    input  logic capture_enable,
    output logic bank_busy,
    input  logic record_valid,
    output logic record_ready,
    input  logic ctx_free,
    input  logic fault_room,
    output logic qrd_valid,
    input  logic qrd_ready,
    output logic info_valid,

    // Folded outputs
    output logic [OBSERVE_W-1:0] observe
);

  // Channel beat and closed group, as the packet reader drives them
  typedef struct packed {
    logic [CH_BEAT_W-1:0]   capture_beat;
    logic [AXIS_W-1:0]      capture_data;
    logic                   malformed;
    logic                   bus_error;
    desc_t                  desc;
    logic [SLOT_W-1:0]      slot;
    logic [GROUP_IDX_W-1:0] group_index;
    logic                   job_last;
    logic [IQ_W-1:0]        magnitude;
    logic [NT_MAX-1:0]      zero_layer;
    logic [IN_SAT_W-1:0]    sat_count;
    logic [IQ_W-2:0]        y_magnitude;
  } loaded_t;

  // Flag faults, as the fault queue takes them
  typedef struct packed {
    fault_event_t sigma_zero;
    fault_event_t zero_layer;
    fault_event_t input_sat;
    fault_event_t y_overflow;
  } faults_t;

  // Extended channel to the QRD and group information to the later units
  typedef struct packed {
    faults_t                             faults;
    logic [CTX_W-1:0]                    qrd_ctx;
    logic [JOB_ID_W-1:0]                 qrd_job_id;
    logic [GROUP_IDX_W-1:0]              qrd_group_index;
    logic [3:0]                          qrd_layers;
    mod_e                                qrd_modulation;
    det_mode_e                           qrd_det_mode;
    logic                                qrd_bank;
    logic                                qrd_sigma_zero;
    logic [SIGMA_E_W-1:0]                qrd_sigma_e;
    logic [NR-1:0][NT_MAX-1:0][QR_W-1:0] qrd_h_re;
    logic [NR-1:0][NT_MAX-1:0][QR_W-1:0] qrd_h_im;
    logic [CTX_W-1:0]                    info_ctx;
    logic [SLOT_W-1:0]                   info_slot;
    logic [JOB_ID_W-1:0]                 info_job_id;
    logic [GROUP_IDX_W-1:0]              info_group_index;
    logic                                info_job_last;
    logic                                info_malformed;
    logic                                info_bus_error;
    logic [3:0]                          info_layers;
    mod_e                                info_modulation;
    logic [K_W-1:0]                      info_k;
    logic [GAIN_W-1:0]                   info_gain;
    logic [CLIP_W-1:0]                   info_clip;
    logic [RE_COUNT_W-1:0]               info_re_count;
    logic [EXP_W-1:0]                    info_exponent;
    logic [IN_SAT_W-1:0]                 info_input_sat_count;
    logic                                info_sigma_zero;
    logic                                info_input_sat;
    logic [NT_MAX-1:0]                   info_zero_layer;
  } observed_t;

  logic      [$bits(loaded_t)-1:0] chain;
  loaded_t                         loaded;
  logic                            held_capture_enable;
  logic                            held_record_valid;
  logic                            held_ctx_free;
  logic                            held_fault_room;
  logic                            held_qrd_ready;
  logic                            normalize_bank_busy;
  logic                            normalize_record_ready;
  faults_t                         faults;
  faults_t                         taken_faults;
  observed_t                       observed;

  pmd_qrd_in_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) qrd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Shift the channel beats and the closed group in
  pmd_load_chain_syn #(
      .WIDTH ($bits(loaded_t)),
      .LOAD_W(LOAD_W)
  ) u_load (
      .clk      (clk),
      .load_data(load_data),
      .chain    (chain)
  );

  assign loaded = loaded_t'(chain);

  // Register the handshakes and enables, as the packet reader, the packer, the fault queue
  // and the QRD drive and take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_capture_enable <= 1'b0;
      held_record_valid   <= 1'b0;
      held_ctx_free       <= 1'b0;
      qrd_valid           <= 1'b0;
      info_valid          <= 1'b0;
    end else begin
      held_capture_enable <= capture_enable;
      held_record_valid   <= record_valid;
      held_ctx_free       <= ctx_free;
      qrd_valid           <= qrd.valid;
      info_valid          <= info.valid;
    end
    held_fault_room <= fault_room;
    held_qrd_ready  <= qrd_ready;
    bank_busy       <= normalize_bank_busy;
    record_ready    <= normalize_record_ready;
  end

  assign qrd.ready = held_qrd_ready;

  pmd_normalize #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .Y_W   (Y_W),
      .DMA   (DMA)
  ) u_normalize (
      .clk               (clk),
      .rst_n             (rst_n),
      .capture_enable    (held_capture_enable),
      .capture_beat      (loaded.capture_beat),
      .capture_data      (loaded.capture_data),
      .bank_busy         (normalize_bank_busy),
      .record_valid      (held_record_valid),
      .record_ready      (normalize_record_ready),
      .record_malformed  (loaded.malformed),
      .record_bus_error  (loaded.bus_error),
      .record_desc       (loaded.desc),
      .record_slot       (loaded.slot),
      .record_group_index(loaded.group_index),
      .record_job_last   (loaded.job_last),
      .record_magnitude  (loaded.magnitude),
      .record_zero_layer (loaded.zero_layer),
      .record_sat_count  (loaded.sat_count),
      .record_y_magnitude(loaded.y_magnitude),
      .ctx_free          (held_ctx_free),
      .fault_room        (held_fault_room),
      .fault_sigma_zero  (faults.sigma_zero),
      .fault_zero_layer  (faults.zero_layer),
      .fault_input_sat   (faults.input_sat),
      .fault_y_overflow  (faults.y_overflow),
      .qrd               (qrd.source),
      .info              (info.source)
  );

  // Take the flag faults into flops, as the fault queue does
  always_ff @(posedge clk) begin
    taken_faults <= faults;
  end

  // Fold the outputs onto the pins. The channel and the group information leave the
  // normalizer's own output registers, so no flop is added in front of the fold.
  always_comb begin
    observed.faults               = taken_faults;
    observed.qrd_ctx              = qrd.ctx;
    observed.qrd_job_id           = qrd.job_id;
    observed.qrd_group_index      = qrd.group_index;
    observed.qrd_layers           = qrd.layers;
    observed.qrd_modulation       = qrd.modulation;
    observed.qrd_det_mode         = qrd.det_mode;
    observed.qrd_bank             = qrd.bank;
    observed.qrd_sigma_zero       = qrd.sigma_zero;
    observed.qrd_sigma_e          = qrd.sigma_e;
    observed.info_ctx             = info.ctx;
    observed.info_slot            = info.slot;
    observed.info_job_id          = info.job_id;
    observed.info_group_index     = info.group_index;
    observed.info_job_last        = info.job_last;
    observed.info_malformed       = info.malformed;
    observed.info_bus_error       = info.bus_error;
    observed.info_layers          = info.layers;
    observed.info_modulation      = info.modulation;
    observed.info_k               = info.k;
    observed.info_gain            = info.gain;
    observed.info_clip            = info.clip;
    observed.info_re_count        = info.re_count;
    observed.info_exponent        = info.exponent;
    observed.info_input_sat_count = info.input_sat_count;
    observed.info_sigma_zero      = info.sigma_zero;
    observed.info_input_sat       = info.input_sat;
    observed.info_zero_layer      = info.zero_layer;
    for (int antenna = 0; antenna < NR; antenna++) begin
      for (int layer = 0; layer < NT_MAX; layer++) begin
        observed.qrd_h_re[antenna][layer] = qrd.h_re[antenna][layer];
        observed.qrd_h_im[antenna][layer] = qrd.h_im[antenna][layer];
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
