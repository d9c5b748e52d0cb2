// RE buffer room checker

module pmd_re_room_checker #(
    parameter bit DMA = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic re_payload_offered,
    input logic re_space
);

  default clocking @(posedge clk);
  endclocking

  // Skip time 0, where random initial values can show a clock edge before reset is driven
  default disable iff (!rst_n || $time == 0);

  // The DMA reads a channel only once the RE buffer can take its group's REs and every RE
  // beat before them, so ingest never holds an RE payload beat back for want of a slot.
  // Handset streams are not paced and may fill the RE buffer.
  if (DMA) begin : g_paced
    a_re_payload_room :
    assert property (re_payload_offered |-> re_space)
    else $error("RE payload beat held back on a full RE buffer");
  end else begin : g_free
    logic unused_offer;
    assign unused_offer = re_payload_offered ^ re_space;
  end

endmodule
