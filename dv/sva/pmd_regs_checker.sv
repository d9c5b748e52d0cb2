// Register file checker

module pmd_regs_checker
  import pmd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,
    input logic [           3:0] irq_status,
    input logic [           3:0] irq_enable,
    input logic                  submit_valid,
    input logic                  ring_submit,
    input logic                  ring_submit_valid,
    input logic                  apb_submit,
    input logic                  submit_accept,
    input logic                  submit_overflow,
    input logic                  abort_valid,
    input logic                  completion_pop,
    input logic                  completion_valid,
    input logic [      SLOT_W:0] completion_level,
    input logic                  capture_valid,
    input logic                  capture_clear,
    input logic [          28:0] capture_word,
    input logic [           3:0] event_valid,
    input logic [           3:0] event_code_zero,
    input logic                  fault_count_write,
    input logic [          15:0] fault_count      [FAULT_CODES]
);

  logic reset_seen;
  logic running;
  logic access_phase;
  logic irq_expected;

  default clocking @(posedge clk);
  endclocking

  // A look-back that can reach a reset edge takes rst_n as well. The values sampled there
  // are those from before the reset, and the disable does not cover the cycle after it.
  default disable iff (!running);

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign running      = rst_n && reset_seen;
  assign access_phase = psel && penable;
  assign irq_expected = (irq_status & irq_enable) != '0;

  // APB slave in and out of reset
  a_pready_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !pready)
  else $error("pready high in reset");

  a_zero_wait :
  assert property (access_phase |-> pready)
  else $error("access phase held with pready low");

  a_pslverr_with_pready :
  assert property (disable iff (!reset_seen) pslverr |-> pready && access_phase)
  else $error("pslverr outside a completing access");

  a_prdata_idle :
  assert property (disable iff (!reset_seen) !(access_phase && !pwrite) |-> prdata == '0)
  else $error("prdata driven outside a read");

  // Commands only from a completing access, judged out of reset because the command
  // lines are internal
  a_submit_access :
  assert property (submit_valid && !ring_submit |-> pready && access_phase && pwrite)
  else $error("submit outside a write");

  // Ring descriptors enter only in cycles free of APB commands, and only when held
  a_ring_submit_alone :
  assert property (ring_submit |-> ring_submit_valid && submit_accept && !apb_submit &&
      !abort_valid && !$past(
      rst_n && abort_valid
  ))
  else $error("ring descriptor entered beside an APB command or without a free slot");

  a_ring_submit_waits :
  assert property (ring_submit_valid && !ring_submit |=> ring_submit_valid)
  else $error("ring descriptor withdrawn before it was entered");

  c_ring_submit_behind_apb :
  cover property (ring_submit_valid && apb_submit ##1 ring_submit);

  a_abort_access :
  assert property (abort_valid |-> pready && access_phase && pwrite)
  else $error("abort outside a write");

  a_pop_not_empty :
  assert property (completion_pop |->
      completion_level != '0 && completion_valid && access_phase && !pwrite)
  else $error("completion popped while empty or outside a read");

  a_level_range :
  assert property (completion_level <= (SLOT_W + 1)'(SLOTS))
  else $error("completion level %0d", completion_level);

  // Refused submit
  a_refused_submit :
  assert property (submit_valid && !submit_accept |-> pslverr ##1 submit_overflow)
  else $error("refused submit without pslverr and SUBMIT_OVERFLOW");

  // Interrupt line
  a_irq_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !irq)
  else $error("irq high in reset");

  a_irq_registered :
  assert property (##1 $past(running) |-> irq == $past(irq_expected))
  else $error("irq does not follow IRQ_STATUS and IRQ_ENABLE");

  a_fault_cause :
  assert property (event_valid != '0 |=> irq_status[1])
  else $error("fault without the FAULT cause");

  // Fault capture and counters
  a_fault_code :
  assert property ((event_valid & event_code_zero) == '0)
  else $error("fault raised with code zero");

  a_capture_on_fault :
  assert property (event_valid != '0 |=> capture_valid)
  else $error("fault not captured");

  a_capture_sticky :
  assert property (capture_valid && !capture_clear && event_valid == '0 |=> $stable(capture_word))
  else $error("fault capture changed while valid");

  for (genvar code = 0; code < FAULT_CODES; code++) begin : g_count
    logic [15:0] count;

    assign count = fault_count[code];

    a_count_not_down :
    assert property (##1 count < $past(count) |-> $past(fault_count_write))
    else $error("fault counter %0d went down without a write", code);

    a_count_saturates :
    assert property (count == 16'hFFFF && !fault_count_write |=> count == 16'hFFFF)
    else $error("fault counter %0d wrapped", code);
  end

endmodule
