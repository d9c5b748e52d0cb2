// Integrated clock gate

module pmd_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic force_enable,
    output logic gated_clk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (force_enable),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  // Latch enable while clk is low
  always_latch begin
    if (!clk) begin
      enable_latched = enable | force_enable;
    end
  end

  assign gated_clk = clk & enable_latched;
`endif

endmodule
