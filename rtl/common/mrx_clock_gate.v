// ============================================================================
// mrx_clock_gate.v : latch-based clock gate cell
// ============================================================================

module mrx_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gated_clk
);

  reg enable_latch;

  // Transparent while clk is low, so the enable settles before the rising edge
  always @(clk or enable or test_enable) begin
    if (!clk) enable_latch <= enable | test_enable;
  end

  assign gated_clk = clk & enable_latch;

endmodule
