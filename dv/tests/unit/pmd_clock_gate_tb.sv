// Clock gate testbench top

module pmd_clock_gate_tb (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       enable,
    input  logic       force_enable,
    output logic       gated_clk,
    output logic [7:0] source_count,
    output logic [7:0] gated_count,
    output logic [7:0] captured_count
);

  // Hold the counters in reset from time zero until the test has driven rst_n low for a
  // clock edge, because they would otherwise count from the random state.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  pmd_clock_gate u_clock_gate (
      .clk         (clk),
      .enable      (enable),
      .force_enable(force_enable),
      .gated_clk   (gated_clk)
  );

  // Count every clk edge
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      source_count <= '0;
    end else begin
      source_count <= source_count + 8'd1;
    end
  end

  // Count gated edges and sample the ungated counter across the gate
  always_ff @(posedge gated_clk) begin
    if (!unit_rst_n) begin
      gated_count <= '0;
    end else begin
      gated_count <= gated_count + 8'd1;
    end
    captured_count <= source_count;
  end

endmodule
