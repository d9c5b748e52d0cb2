// Pocono-MIMO detector package

package pmd_pkg;

  // Build limits
  localparam int unsigned NR_HS = 4;
  localparam int unsigned NT_MAX_HS = 4;
  localparam int unsigned NR_CPE = 8;
  localparam int unsigned NT_MAX_CPE = 8;
  localparam int unsigned RE_INTERVAL_HS = 4;
  localparam int unsigned RE_INTERVAL_CPE = 8;
  localparam int unsigned MIN_RBS_HS = 1;
  localparam int unsigned MIN_RBS_CPE = 2;
  localparam int unsigned MAX_RBS = 4;
  localparam int unsigned RE_PER_RB = 12;
  localparam int unsigned MAX_GROUP_RES = MAX_RBS * RE_PER_RB;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned K_MAX = 16;
  localparam int unsigned K_W = 5;
  localparam int unsigned K_FAST_MAX = 8;
  localparam int unsigned KBEST_LEVEL_FAST = K_FAST_MAX + 10;
  localparam int unsigned KBEST_LEVEL_SLOW = K_MAX + 10;
  localparam int unsigned Q_MAX = 6;
  localparam int unsigned AXIS_BITS_MAX = 3;
  localparam int unsigned PAM_MAX = 8;

  // Release number, read from VERSION
  localparam int unsigned RELEASE_W = 8;
  localparam logic [RELEASE_W-1:0] RELEASE_MAJOR = 8'd1;
  localparam logic [RELEASE_W-1:0] RELEASE_MINOR = 8'd0;

  // Group contexts, reorder buffer and RE buffer
  localparam int unsigned CTX = 32;
  localparam int unsigned CTX_W = $clog2(CTX);
  localparam int unsigned ROB_DEPTH = 64;
  localparam int unsigned ROB_W = $clog2(ROB_DEPTH);
  localparam int unsigned RE_BUF_DEPTH = 512;
  localparam int unsigned RE_BUF_W = $clog2(RE_BUF_DEPTH);
  localparam int unsigned RE_COUNT_W = $clog2(MAX_GROUP_RES + 1);

  // Units that store the group parameters, by store enable on pmd_grp_param_if
  localparam int unsigned PARAM_RE_ISSUE = 0;
  localparam int unsigned PARAM_MVE = 1;
  localparam int unsigned PARAM_LMMSE = 2;
  localparam int unsigned PARAM_KBEST = 3;
  localparam int unsigned PARAM_LIST = 4;
  localparam int unsigned PARAM_PACK = 5;
  localparam int unsigned PARAM_UNITS = 6;

  // Stream and register widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXIS_W = 64;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned JOB_ID_W = 8;
  localparam int unsigned GROUP_IDX_W = 16;
  localparam int unsigned GROUP_COUNT_W = 16;
  localparam int unsigned DESC_WORDS = 16;

  // CPE AXI4 master and descriptor ring
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_BURST_MAX = 16;
  localparam int unsigned AXI_BOUNDARY_BYTES = 4096;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_ID_W-1:0] AXI_ID_DATA = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RING = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WRITE = 4'd0;
  localparam int unsigned RING_ENTRIES_MAX = 256;
  localparam int unsigned RING_INDEX_W = $clog2(RING_ENTRIES_MAX) + 1;
  localparam int unsigned DESC_BYTES = DESC_WORDS * APB_DATA_W / 8;

  // DMA read buffering: bursts outstanding and stream buffer beats
  localparam int unsigned DMA_CH_BUFFER_BEATS = 32;
  localparam int unsigned DMA_RE_BUFFER_BEATS = 64;
  localparam int unsigned DMA_READS_OUTSTANDING = 8;
  localparam int unsigned DMA_WRITES_OUTSTANDING = 8;

  // DMA write burst sequence numbers
  localparam int unsigned DMA_WRITE_SEQUENCE_W = 6;

  // DMA read packets, counted in AXI beats
  localparam int unsigned DMA_SAMPLE_BYTES = 4;
  localparam int unsigned DMA_CH_BEATS_PER_LAYER = NR_CPE * DMA_SAMPLE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned DMA_RE_BEATS_PER_RB =
      RE_PER_RB * NR_CPE * DMA_SAMPLE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned DMA_PACKET_BEATS_MAX = MAX_RBS * DMA_RE_BEATS_PER_RB;
  localparam int unsigned DMA_PACKET_BEATS_W = $clog2(DMA_PACKET_BEATS_MAX + 1);
  localparam int unsigned DMA_BURST_W = $clog2(AXI_BURST_MAX + 1);
  localparam int unsigned DMA_BUFFER_COUNT_W = $clog2(DMA_RE_BUFFER_BEATS + 1);
  localparam int unsigned DMA_PACKETS_QUEUED = 4;
  localparam int unsigned DMA_PACKETS_W = $clog2(DMA_PACKETS_QUEUED + 2);

  // Channels read and not yet taken by the QRD, at most
  localparam int unsigned DMA_CHANNELS_AHEAD = 2;
  localparam int unsigned CHANNELS_HELD_W = 2;
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_BEAT_BYTES;

  // Input samples and noise level
  localparam int unsigned IQ_W = 16;
  localparam int unsigned SIGMA_W = 20;
  localparam int unsigned SIGMA_FRAC = 4;
  localparam int unsigned SIGMA_E_W = 20;
  localparam int unsigned SIGMA_E_FRAC = 6;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned NORM_TARGET_MSB = 15;

  // Modulation scale 1/sqrt(Es) as mantissa and shift
  localparam int unsigned MOD_SCALE_FRAC = 16;
  localparam int unsigned H_SCALE_SHIFT = 18;
  localparam logic [15:0] MOD_SCALE_QPSK = 16'd46341;
  localparam logic [15:0] MOD_SCALE_QAM16 = 16'd41449;
  localparam logic [15:0] MOD_SCALE_QAM64 = 16'd40450;

  // QRD words
  localparam int unsigned QR_W = 18;
  localparam int unsigned Q_FRAC = 16;
  localparam int unsigned QR_WORK_FRAC = 3;
  localparam int unsigned QR_WORK_W = QR_W + QR_WORK_FRAC;
  localparam int unsigned CORDIC_GUARD = 3;
  localparam int unsigned CORDIC_W = QR_WORK_W + 1 + CORDIC_GUARD;
  localparam int unsigned CORDIC_ITER = 16;
  localparam int unsigned CORDIC_GAIN_FRAC = 16;
  localparam logic [16:0] CORDIC_GAIN_INV = 17'd39797;
  localparam int unsigned NORM_W = 42;
  localparam int unsigned RANK_THRESHOLD = 64;
  localparam int unsigned EXTENSION_SHIFT = SIGMA_E_FRAC - QR_WORK_FRAC;
  localparam int unsigned EXTENSION_W = SIGMA_E_W - EXTENSION_SHIFT;

  // Received vector after the exponent shift
  localparam int unsigned Y_FRAC = 2;
  localparam int unsigned Y_GUARD_HS = 4;
  localparam int unsigned Y_GUARD_CPE = 5;
  localparam int unsigned H_FULL_SCALE_MSB = 14;
  localparam int unsigned Y_W_HS = 1 + H_FULL_SCALE_MSB + Y_GUARD_HS + Y_FRAC;
  localparam int unsigned Y_W_CPE = 1 + H_FULL_SCALE_MSB + Y_GUARD_CPE + Y_FRAC;

  // Newton-Raphson reciprocal
  localparam int unsigned RECIP_IN_W = 40;
  localparam int unsigned RECIP_M_W = 16;
  localparam int unsigned RECIP_Z_W = 17;
  localparam int unsigned RECIP_Z_FRAC = 16;
  localparam int unsigned RECIP_POS_W = 6;
  localparam int unsigned RECIP_SEED_BITS = 4;
  localparam int unsigned RECIP_ITER = 2;

  // R inverse, filter and LMMSE estimate
  localparam int unsigned RINV_W = 22;
  localparam int unsigned RINV_FRAC = 20;
  localparam int unsigned RINV_ACC_W = 48;
  localparam int unsigned F_W = 18;
  localparam int unsigned W_FRAC = 17;
  localparam int unsigned MVE_ACC_W = 48;
  localparam int unsigned MVE_SHIFT_W = 6;
  localparam int unsigned X_W = 16;
  localparam int unsigned X_FRAC = 10;
  localparam int unsigned BETA_W = 17;
  localparam int unsigned BETA_FRAC = 16;

  // K-best datapath
  localparam int unsigned KB_R_W = 16;
  localparam int unsigned KB_Z_W = 20;
  localparam int unsigned KB_SHIFT = 2;
  localparam int unsigned PED_W = 20;
  localparam int unsigned PED_FINE_BITS = 6;
  localparam int unsigned PED_SHIFT_W = 6;

  // LLRs
  localparam int unsigned LI_W = 24;
  localparam int unsigned LI_FRAC = 4;
  localparam int unsigned SCALE_SHIFT_W = 7;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned GAIN_FRAC = 8;
  localparam int unsigned CLIP_W = 7;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned LLRS_PER_BEAT = AXIS_W / LLR_W;
  localparam int unsigned LLR_SAT_W = 12;
  localparam int unsigned IN_SAT_W = 8;

  // Detector selection
  localparam int unsigned METRIC_W = 8;
  localparam int unsigned METRIC_FRAC = 3;
  localparam int unsigned BUCKETS = 8;
  localparam int unsigned BUCKET_W = $clog2(BUCKETS);
  localparam int unsigned BANKS = 2;
  localparam int unsigned MODS = 3;

  typedef enum logic [1:0] {
    MOD_QPSK  = 2'd0,
    MOD_QAM16 = 2'd1,
    MOD_QAM64 = 2'd2
  } mod_e;

  typedef enum logic [1:0] {
    DET_AUTO  = 2'd0,
    DET_LMMSE = 2'd1,
    DET_KBEST = 2'd2
  } det_mode_e;

  typedef enum logic [1:0] {
    PKT_CHANNEL = 2'd0,
    PKT_RE      = 2'd1
  } pkt_type_e;

  // Group status codes
  typedef enum logic [3:0] {
    GRP_OK        = 4'd0,
    GRP_MALFORMED = 4'd1,
    GRP_ABORTED   = 4'd2,
    GRP_BUS_ERROR = 4'd3
  } grp_code_e;

  // Job completion codes
  typedef enum logic [3:0] {
    JOB_OK          = 4'd0,
    JOB_DESC_ERROR  = 4'd1,
    JOB_GROUP_ERROR = 4'd2,
    JOB_ABORTED     = 4'd3,
    JOB_BUS_ERROR   = 4'd4
  } job_code_e;

  // Fault codes
  typedef enum logic [3:0] {
    FAULT_NONE           = 4'd0,
    FAULT_DESC_FIELD     = 4'd1,
    FAULT_DESC_DUP_ID    = 4'd2,
    FAULT_PKT_HEADER     = 4'd3,
    FAULT_PKT_LENGTH     = 4'd4,
    FAULT_PKT_STRAY      = 4'd5,
    FAULT_SIGMA_ZERO     = 4'd6,
    FAULT_RANK_DEFICIENT = 4'd7,
    FAULT_ZERO_LAYER     = 4'd8,
    FAULT_INPUT_SAT      = 4'd9,
    FAULT_ABORTED        = 4'd10,
    FAULT_BUS_ERROR      = 4'd11,
    FAULT_RING_FETCH     = 4'd12
  } fault_code_e;

  localparam int unsigned FAULT_CODES = 16;

  // Group status flags
  typedef struct packed {
    logic llr_sat;
    logic recip_sat;
    logic kbest;
    logic y_overflow;
    logic input_sat;
    logic zero_layer;
    logic rank_deficient;
    logic sigma_zero;
  } grp_flags_t;

  // Job descriptor, decoded from its sixteen-word image
  typedef struct packed {
    logic [JOB_ID_W-1:0]      job_id;
    logic [3:0]               layers;
    mod_e                     modulation;
    logic [K_W-1:0]           k;
    det_mode_e                det_mode;
    logic                     bank;
    logic [SIGMA_W-1:0]       sigma;
    logic [GAIN_W-1:0]        gain;
    logic [CLIP_W-1:0]        clip;
    logic [2:0]               group_rbs;
    logic [GROUP_COUNT_W-1:0] group_count;
    logic [AXI_ADDR_W-1:0]    channel_addr;
    logic [AXI_ADDR_W-1:0]    re_addr;
    logic [AXI_ADDR_W-1:0]    llr_addr;
  } desc_t;

  // Completion record as read from the completion register
  typedef struct packed {
    logic [GROUP_COUNT_W-1:0] bad_groups;
    logic [JOB_ID_W-1:0]      job_id;
    job_code_e                code;
    logic [2:0]               reserved;
    logic                     valid;
  } completion_t;

  // Group status beat
  typedef struct packed {
    logic [LLR_SAT_W-1:0]   llr_sat_count;
    logic [IN_SAT_W-1:0]    input_sat_count;
    logic [EXP_W-1:0]       exponent;
    logic [GROUP_IDX_W-1:0] group_index;
    logic [JOB_ID_W-1:0]    job_id;
    grp_flags_t             flags;
    logic [3:0]             reserved;
    grp_code_e              code;
  } status_word_t;

  // Sideband of the core's LLR stream, so that the CPE DMA knows each beat's group
  typedef struct packed {
    logic [GROUP_IDX_W-1:0] group_index;
    logic [SLOT_W-1:0]      slot;
    logic                   status;
  } llr_user_t;

  localparam int unsigned LLR_USER_W = $bits(llr_user_t);

  // Packet header beat
  typedef struct packed {
    logic [15:0]            reserved_hi;
    logic [15:0]            beats;
    logic [5:0]             reserved_lo;
    pkt_type_e              pkt_type;
    logic [GROUP_IDX_W-1:0] group_index;
    logic [JOB_ID_W-1:0]    job_id;
  } header_t;

  // Fault event towards the capture register
  typedef struct packed {
    logic                   valid;
    fault_code_e            code;
    logic [JOB_ID_W-1:0]    job_id;
    logic [GROUP_IDX_W-1:0] group_index;
  } fault_event_t;

  // Tag carried with every RE
  typedef struct packed {
    logic [3:0]            layers;
    mod_e                  modulation;
    logic [CTX_W-1:0]      ctx;
    logic [ROB_W-1:0]      seq;
    logic [RE_COUNT_W-1:0] re_index;
    logic                  first;
    logic                  last;
    logic                  kbest;
    logic [4:0]            y_overflow;
  } re_tag_t;

  // Bits per symbol of a modulation
  function automatic int unsigned bits_per_symbol(mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 2;
      MOD_QAM16: return 4;
      default:   return 6;
    endcase
  endfunction

  // PAM levels per axis of a modulation
  function automatic int unsigned pam_levels(mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 2;
      MOD_QAM16: return 4;
      default:   return 8;
    endcase
  endfunction

  // Modulation scale mantissa
  function automatic logic [15:0] mod_scale(mod_e modulation);
    case (modulation)
      MOD_QPSK:  return MOD_SCALE_QPSK;
      MOD_QAM16: return MOD_SCALE_QAM16;
      default:   return MOD_SCALE_QAM64;
    endcase
  endfunction

  // Extra shift of y relative to H for the lattice
  function automatic logic [1:0] mod_shift(mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 2'd0;
      MOD_QAM16: return 2'd1;
      default:   return 2'd2;
    endcase
  endfunction

  // Symbol energy on the odd-integer lattice
  function automatic logic [5:0] lattice_energy(mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 6'd2;
      MOD_QAM16: return 6'd10;
      default:   return 6'd42;
    endcase
  endfunction

  // Reciprocal seed, 1/(1 + (2i+1)/32) in U1.16
  function automatic logic [RECIP_Z_W-1:0] recip_seed(logic [RECIP_SEED_BITS-1:0] index);
    case (index)
      4'd0:    return 17'd63550;
      4'd1:    return 17'd59919;
      4'd2:    return 17'd56680;
      4'd3:    return 17'd53773;
      4'd4:    return 17'd51150;
      4'd5:    return 17'd48771;
      4'd6:    return 17'd46603;
      4'd7:    return 17'd44620;
      4'd8:    return 17'd42799;
      4'd9:    return 17'd41121;
      4'd10:   return 17'd39569;
      4'd11:   return 17'd38130;
      4'd12:   return 17'd36792;
      4'd13:   return 17'd35545;
      4'd14:   return 17'd34380;
      default: return 17'd33288;
    endcase
  endfunction

  // Fractional part of log2(1 + f/8) in eighths
  function automatic logic [2:0] log2_fraction(logic [2:0] mantissa);
    case (mantissa)
      3'd0:    return 3'd0;
      3'd1:    return 3'd1;
      3'd2:    return 3'd3;
      3'd3:    return 3'd4;
      3'd4:    return 3'd5;
      3'd5:    return 3'd6;
      3'd6:    return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

endpackage
