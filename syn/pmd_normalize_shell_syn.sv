// Normalizer shell for layout

// This file defines pmd_normalize in place of the RTL module, so that a layout of pmd_ingest
// holds the packet reader and the fault queue without the normalizer, which is laid out on its
// own. List it instead of rtl/pmd_normalize.sv. The shell takes the inputs that the packet
// reader drives into flops, folds them into a short chain, and drives the outputs that the
// reader and the fault queue read from that chain. The QRD and group information ports
// leave ingest without passing through its own logic, so they are tied low.

module pmd_normalize #(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned Y_W = 21,
    parameter bit DMA = 1'b0,
    localparam int unsigned CH_BEATS = NR * NT_MAX / 2,
    localparam int unsigned CH_BEAT_W = $clog2(CH_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // Channel capture bank
    input  logic                       capture_enable,
    input  logic [      CH_BEAT_W-1:0] capture_beat,
    input  logic [pmd_pkg::AXIS_W-1:0] capture_data,
    output logic                       bank_busy,

    // Closed group from the packet reader
    input  logic                                      record_valid,
    output logic                                      record_ready,
    input  logic                                      record_malformed,
    input  logic                                      record_bus_error,
    input  pmd_pkg::desc_t                            record_desc,
    input  logic           [     pmd_pkg::SLOT_W-1:0] record_slot,
    input  logic           [pmd_pkg::GROUP_IDX_W-1:0] record_group_index,
    input  logic                                      record_job_last,
    input  logic           [       pmd_pkg::IQ_W-1:0] record_magnitude,
    input  logic           [              NT_MAX-1:0] record_zero_layer,
    input  logic           [   pmd_pkg::IN_SAT_W-1:0] record_sat_count,
    input  logic           [       pmd_pkg::IQ_W-2:0] record_y_magnitude,

    input logic ctx_free,

    // Group flag faults
    input  logic                  fault_room,
    output pmd_pkg::fault_event_t fault_sigma_zero,
    output pmd_pkg::fault_event_t fault_zero_layer,
    output pmd_pkg::fault_event_t fault_input_sat,
    output pmd_pkg::fault_event_t fault_y_overflow,

    pmd_qrd_in_if.source   qrd,
    pmd_grp_info_if.source info
);

  import pmd_pkg::*;

  localparam int unsigned SHELL_W = 4;

  typedef struct packed {
    logic                   capture_enable;
    logic [CH_BEAT_W-1:0]   capture_beat;
    logic [AXIS_W-1:0]      capture_data;
    logic                   record_valid;
    logic                   record_malformed;
    logic                   record_bus_error;
    desc_t                  record_desc;
    logic [SLOT_W-1:0]      record_slot;
    logic [GROUP_IDX_W-1:0] record_group_index;
    logic                   record_job_last;
    logic [IQ_W-1:0]        record_magnitude;
    logic [NT_MAX-1:0]      record_zero_layer;
    logic [IN_SAT_W-1:0]    record_sat_count;
    logic [IQ_W-2:0]        record_y_magnitude;
    logic                   ctx_free;
    logic                   fault_room;
  } taken_t;

  typedef struct packed {
    logic         bank_busy;
    logic         record_ready;
    fault_event_t sigma_zero;
    fault_event_t zero_layer;
    fault_event_t input_sat;
    fault_event_t y_overflow;
  } driven_t;

  logic    [        SHELL_W-1:0] folded;
  logic    [$bits(driven_t)-1:0] chain;
  driven_t                       driven;

  // Take the inputs into flops and fold them
  pmd_observe_syn #(
      .WIDTH    ($bits(taken_t)),
      .OBSERVE_W(SHELL_W)
  ) u_observe (
      .clk(clk),
      .bits(taken_t
'{
          capture_enable: capture_enable,
          capture_beat: capture_beat,
          capture_data: capture_data,
          record_valid: record_valid,
          record_malformed: record_malformed,
          record_bus_error: record_bus_error,
          record_desc: record_desc,
          record_slot: record_slot,
          record_group_index: record_group_index,
          record_job_last: record_job_last,
          record_magnitude: record_magnitude,
          record_zero_layer: record_zero_layer,
          record_sat_count: record_sat_count,
          record_y_magnitude: record_y_magnitude,
          ctx_free: ctx_free,
          fault_room: fault_room
      }
      ),
      .observe(folded)
  );

  // Drive the reader's handshakes and the flag faults
  pmd_load_chain_syn #(
      .WIDTH ($bits(driven_t)),
      .LOAD_W(SHELL_W)
  ) u_load (
      .clk      (clk),
      .load_data(folded),
      .chain    (chain)
  );

  assign driven           = driven_t'(chain);
  assign bank_busy        = driven.bank_busy;
  assign record_ready     = driven.record_ready;
  assign fault_sigma_zero = driven.sigma_zero;
  assign fault_zero_layer = driven.zero_layer;
  assign fault_input_sat  = driven.input_sat;
  assign fault_y_overflow = driven.y_overflow;

  // Tie the QRD and group information ports
  assign qrd.valid        = 1'b0;
  assign qrd.ctx          = '0;
  assign qrd.job_id       = '0;
  assign qrd.group_index  = '0;
  assign qrd.layers       = '0;
  assign qrd.modulation   = MOD_QPSK;
  assign qrd.det_mode     = DET_AUTO;
  assign qrd.bank         = 1'b0;
  assign qrd.sigma_zero   = 1'b0;
  assign qrd.sigma_e      = '0;

  always_comb begin
    for (int antenna = 0; antenna < NR; antenna++) begin
      for (int layer = 0; layer < NT_MAX; layer++) begin
        qrd.h_re[antenna][layer] = '0;
        qrd.h_im[antenna][layer] = '0;
      end
    end
  end

  assign info.valid           = 1'b0;
  assign info.ctx             = '0;
  assign info.slot            = '0;
  assign info.job_id          = '0;
  assign info.group_index     = '0;
  assign info.job_last        = 1'b0;
  assign info.malformed       = 1'b0;
  assign info.bus_error       = 1'b0;
  assign info.layers          = '0;
  assign info.modulation      = MOD_QPSK;
  assign info.k               = '0;
  assign info.gain            = '0;
  assign info.clip            = '0;
  assign info.re_count        = '0;
  assign info.exponent        = '0;
  assign info.input_sat_count = '0;
  assign info.sigma_zero      = 1'b0;
  assign info.input_sat       = 1'b0;
  assign info.zero_layer      = '0;

endmodule
